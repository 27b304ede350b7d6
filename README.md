# Zapateado-QRD

Zapateado-QRD is a multiplexed qubit readout discriminator for ASAP7 at
600 MHz. It turns integrated IQ points into 8-bit log-likelihood ratios
(LSB 1/8 nat), hard decisions on a fixed-latency feedback port, and soft
detector frames for a belief-propagation decoder. This repository holds the
IQ build (`zq_iq_top`, 256 qubits, one point per clock). The ADC build and the
calibration statistics are not built yet (see `doc/known_issues.rst`).

```
 s_axis_iq (64-bit points)                       s_axil (AXI4-Lite)
        |                                                |
  zq_iq_ingress                                     zq_regfile --- channel map, static config,
        |                                                |         counters, parameter window
  zq_shot_tagger ---- zq_epoch (bank swap)               |
   |        |                                       zq_param_bank (2 banks x 3 states, SRAM)
   |        | closed rounds + arrival masks              |
   |   zq_lane: parameter read -> zq_likelihood -> zq_llr
   |        |                         |
   |        |                   zq_feedback ------------------------> fb_o (hard decision, LLR)
   |        v
   +--> zq_detector_assembler: round slots, waiting queue, boxplus emitter, frame FIFO
                   |
            m_axis_det (64-bit detector, final and gap frames)
```

## Features

- One IQ point per clock, sustained, with 16 open rounds, timeouts that erase
  missing measurements, and a status for every unusual entry (duplicate, late,
  out of range, unmapped, data qubit in a regular round).
- Two- or three-state Gaussian mixtures per channel, max-star LLRs with a
  correction table, per-channel LLR scale and a leakage flag.
- Double-buffered parameters that swap only at a round boundary, so no round
  mixes parameter sets.
- Detector frames in round order with min-sum boxplus against the previous
  round, final-round frames with data LLRs, head drop with gap frames under
  decoder backpressure, and resynchronisation after a link outage.
- AXI4-Lite register file with a C header (`sw/zq_regs.h`).

The ports, registers and rules are specified in `doc/interface.rst`. The
review of the plan is in `doc/design_review.rst` and the open items in
`doc/known_issues.rst`.

## Use

```
make lint      # Verilator -Wall and slang on the IQ build
make elab      # elaboration check: no latch, loop, undriven or multiply driven net
make test      # model self-tests, unit and top-level tests; ends with "N passed, N failed"
make mutants   # planted one-line faults against the unit tests
make mutants-equiv  # SymbiYosys proof of the mutant recorded as equivalent
make coverage  # top-level tests in Verilator, line and branch coverage of rtl/
make synth     # synthesis of the whole block at 600 MHz, ASAP7 slow corner
make pnr       # place and route of the classifier lane and the detector assembler, one at a time
```

`bash .ci/run` installs what the checks need and runs lint, elab, test,
mutants and the proof of the equivalent mutant. The tools behind each step,
and their versions, are listed in `tools/README.rst`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| feedback latency from point acceptance | at most 24 cycles, on every shot | 24 cycles on every shot | `make test` |
| input rate | one point per clock | one point per clock while enabled | `make test` |
| LLR error against the double-precision model, where its magnitude is under 15 nat | at most 1 LSB | worst 0.56 LSB, no miss, in 4 runs of 100,032 shots (2 and 3 states, condition numbers 1 to 100) | `make test` |
| the same LLRs checked independently with SciPy | at most 1 LSB | worst 0.56 LSB, no miss | `make test` |
| hard decision against LLR sign | always agrees | agrees on every record | `make test` |
| unit and top-level tests | all pass | 36 passed, 0 failed | `make test` |
| mutants, 30 one-line faults across the units | every one killed or proved equivalent, at most two waived | 27 killed, 1 proved equivalent, 2 waived | `make mutants`, `make mutants-equiv` |
| line and branch coverage of rtl/ by the top-level tests | 90% each | 99.1% of lines (1,162 of 1,172), 98.8% of branches (478 of 484), 30 tests | `make coverage` |
| setup slack at 600 MHz, slow corner, layout estimate | no negative slack | +25 ps | `make synth` |
| setup slack at 600 MHz, slow corner, ideal clock and fan-out wires | no negative slack | +28.8 ps (small and variable between runs, see known issues) | `make synth` |
| cells, registers, area of the whole block | none set | 135,014 cells, 33,843 registers, 48,160.6 um2 | `make synth` |
| classifier lane after detailed route: setup and hold at the slow (WC) and fast (BC) corners | no negative slack, no router violation, routed netlist equal to RTL | setup +190.0 ps WC, +515.4 ps BC; hold +48.5 ps WC, +18.0 ps BC; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| detector assembler after detailed route, the same checks | the same | setup +165.7 ps WC, +504.1 ps BC; hold +39.5 ps WC, +13.9 ps BC; 0 violations, 0 unrouted nets; proved equal | `make pnr` |

The block is over 40,000 cells, so `make pnr` takes the classifier lane
(39,211 cells after routing) and the detector assembler (35,997 cells and 70
register-file macros) as units of their own, from one configuration and one
constraints file. The register-file macros are placed so that their M4 pins
sit halfway between M5 tracks (`syn/pnr_macro_pins.tcl`).
