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
make synth     # synthesis at 600 MHz, ASAP7 slow corner
```

`bash .ci/run` installs what the checks need and runs lint, elab, test,
mutants and the proof of the equivalent mutant. The tools behind each step, and their versions, are listed in
`tools/README.rst`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| feedback latency from point acceptance | at most 24 cycles, on every shot | 23 cycles on every shot | `make test` |
| input rate | one point per clock | one point per clock while enabled | `make test` |
| LLR error against the double-precision model, where its magnitude is under 15 nat | at most 1 LSB | worst 0.56 LSB, no miss, in 4 runs of 100,032 shots (2 and 3 states, condition numbers 1 to 100) | `make test` |
| the same LLRs checked independently with SciPy | at most 1 LSB | worst 0.56 LSB, no miss | `make test` |
| hard decision against LLR sign | always agrees | agrees on every record | `make test` |
| unit and top-level tests | all pass | 30 passed, 0 failed | `make test` |
| mutants, 30 one-line faults across the units | every one killed or proved equivalent, at most two waived | 27 killed, 1 proved equivalent, 2 waived | `make mutants`, `make mutants-equiv` |
| setup slack at 600 MHz, slow corner, layout estimate | no negative slack | +36 ps | `make synth` |
| setup slack at 600 MHz, slow corner, ideal clock and fan-out wires | no negative slack | -153.8 ps (missed, see known issues) | `make synth` |
| setup slack at 600 MHz, slow corner, after placement, clock tree and global route | no negative slack | +152 ps (detailed routing did not complete) | `make pnr` |
| cells, registers, area | none set | 128,818 cells, 31,523 registers, 47,242 um2 | `make synth` |
