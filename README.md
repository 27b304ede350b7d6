# Zapateado-QRD

Zapateado-QRD is a multiplexed qubit readout discriminator for ASAP7 at
600 MHz. It turns integrated IQ points, or raw ADC samples, into 8-bit
log-likelihood ratios (LSB 1/8 nat), hard decisions on fixed-latency feedback
ports, and soft detector frames for a belief-propagation decoder, and it
accumulates calibration statistics. There are two builds of one set of units:

- the IQ build (`zq_iq_top`): 256 qubits, one integrated IQ point per clock
  on a 64-bit AXI4-Stream;
- the ADC build (`zq_adc_top`): four feedlines of four 14-bit samples per
  clock (2.4 GS/s) with a trigger port each, eight tones per feedline, one
  classifier lane and one feedback port per feedline.

```
 IQ build                                   ADC build (four feedlines)
 s_axis_iq (64-bit points)                  adc_i[f], trig_*[f]
        |                                          |
  zq_iq_ingress                             zq_adc_feedline x4: zq_sample_ingress -> zq_nco_mixer
        |                                          |   (zq_mix_tone x8) -> zq_integrator -> zq_kernel_filter
        |                                   zq_trig_select (bank, range verdict, R_swap)
        |                                   zq_trig_expander (one tone entry per clock)
        |                                          |
        +-------------> zq_shot_tagger <-----------+     zq_epoch (bank swap)
                         |        |
                         |        | records            s_axil -> zq_regfile (+ statistics,
                         |        v                                 ADC registers, C header)
                         |   IQ: zq_iq_lanes: zq_param_bank (SRAM) -> zq_lane -> zq_feedback -> fb_o
                         |   ADC: zq_adc_lanes: zq_record_join x4 -> zq_lane x4 (zq_param_flops)
                         |        -> zq_feedback x4 -> fb_o[f]; zq_lane_merge (FIFOs, round robin)
                         |        |
                         |        +--> zq_cal_stats: moments, 64 x 64 histogram, capture buffer
                         | closed rounds + arrival masks
                         v
          zq_detector_assembler: round slots, waiting queue, boxplus emitter, frame FIFO
                         |
                  m_axis_det (64-bit detector, final and gap frames)
```

Both tops instantiate one core (`zq_core`) that holds the register file, the
tagger, the epoch, the lanes, the assembler and the statistics. The build field
of the configuration struct picks its lane section.

## Features

- One IQ point per clock, sustained, with 16 open rounds, timeouts that erase
  missing measurements, and a status for every unusual entry (duplicate, late,
  out of range, unmapped, data qubit in a regular round, overrun).
- ADC front end per feedline: trigger port with ready, window start at any
  sample of the word after an alignment delay, OVERRUN of overlapping windows,
  phase-coherent NCOs with a quarter-wave table and interpolation, 32 complex
  mixes per clock (128 in the block), boxcar decimation (D 4 to 64) and
  complex kernels of 1 to 256 taps in two banks of SRAM, with output shift to
  16-bit I and Q.
- ADC build integration: bank, range verdict and highest round decided at
  trigger acceptance for four triggers per cycle, a trigger expander that
  tags one tone per clock with window entries ahead of OVERRUN entries,
  window records joined with the kernel filter's output at window end, four
  lanes with both parameter banks in flops, a round-robin merge, and records
  that carry a generation so that late records never land in a reused slot.
  Feedback leaves 35 to 42 cycles after the window's last sample.
- Two- or three-state Gaussian mixtures per channel, max-star LLRs with a
  correction table, per-channel LLR scale and a leakage flag.
- Double-buffered parameters (mixtures, and in the ADC build kernels, kernel
  lengths and output shifts) that swap only at a round boundary, so no round
  mixes parameter sets. A pending swap completes within a stated bound once
  every round below it has been handed over (one cycle in the IQ build, 1,240
  in the ADC build), because late records of those rounds are then erased
  instead of read on the old bank.
- Detector frames in round order with min-sum boxplus against the previous
  round, final-round frames with data LLRs, head drop with gap frames under
  decoder backpressure, and resynchronisation after a link outage, paired per
  feedline in the ADC build so that feedlines resuming at different rounds
  recover within two triggers.
- Calibration statistics on the classified records (the merged stream in the
  ADC build): 48-bit saturating moments per channel and prepared state, a
  64 x 64 histogram of one channel, and a 1,024-record capture buffer, all at
  one record per clock, with freeze, clears and counted overflows.
- AXI4-Lite register file with a C header (`sw/zq_regs.h`).

The ports, registers and rules are specified in `doc/interface.rst`. The
review of the plan is in `doc/design_review.rst` and the open items in
`doc/known_issues.rst`.

## Use

```
make lint      # Verilator -Wall and slang on the IQ build, the ADC build and the feedline
make elab      # elaboration check of all three: no latch, loop, undriven or multiply driven net
make test      # model self-tests, unit and top-level tests; ends with "N passed, N failed"
make mutants   # planted one-line faults against the unit tests
make mutants-equiv  # SymbiYosys proofs of the mutants recorded as equivalent
make formal    # SymbiYosys proofs of the round queue, the frame emitter and the swap
make coverage  # every test in Verilator: line and branch coverage of rtl/, and the cover points
make sweep     # the random top-level tests over many seeds (outside CI)
make accuracy-adc  # ADC build LLRs at the requirements' size, 100,000 records per seed (outside CI)
make synth     # synthesis of the whole IQ build at 600 MHz, ASAP7 slow corner
make synth-fe  # synthesis of one ADC feedline front end, the same corner
make synth-adc # synthesis of the whole ADC build, the same corner
make pnr       # place and route of the reduced IQ build, one reduced feedline and the ADC units
make gate      # a top-level test and a reset from unknown values on each build's synthesized netlist
```

`bash .ci/run` installs what the checks need and runs lint, elab, test,
mutants, the proofs of the equivalent mutants and the formal proofs, which are
listed with their sizes and depths in `doc/verification.rst`. Coverage is not
yet part of CI, because `make coverage` has not completed a run over the whole
test list (see `doc/known_issues.rst`). The tools behind each step, and their
versions, are listed in `tools/README.rst`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| feedback latency from point acceptance, IQ build | at most 24 cycles, on every shot | 24 cycles on every shot | `make test` |
| feedback latency from a window's last sample at the ADC port, ADC build | at most 48 cycles, on every shot | 35 cycles plus the tone's place in the window, 42 at most (eighth tone), on every window record of every ADC test | `make test` |
| feedback latency of OVERRUN records from trigger acceptance, ADC build | at most 1,024 cycles (the specification's bound) | at most 554 cycles, with all four trigger ports stuck | `make test` |
| input rate | one point per clock | one point per clock while enabled | `make test` |
| LLR error against the double-precision model, where its magnitude is under 15 nat | at most 1 LSB | worst 0.56 LSB, no miss, in 4 runs of 100,032 shots (2 and 3 states, condition numbers 1 to 100) | `make test` |
| the same LLRs checked independently with SciPy | at most 1 LSB | worst 0.56 LSB, no miss | `make test` |
| hard decision against LLR sign | always agrees | agrees on every record | `make test` |
| ADC build LLRs against the double-precision model, where its magnitude is under 15 nat | at most 1 LSB, 100,000 shots per seed | worst 0.551 LSB, no miss, in four runs of 102,400 classified records (2 and 3 states, two seeds each), of which 34% to 43% are under 15 nat; also no miss in the CI-sized `adc_accuracy_2` and `adc_accuracy_3` (19,200 records each) | `make accuracy-adc`, `make test` |
| calibration statistics (moments, histogram bins, capture) against the model | exact | exact at the end of every IQ top-level test, and in `adc_stats` and `adc_model_random` of the ADC build (its capture compared as a set, as the merge order is free), whose calibration run with one OVERRUN trigger in about a hundred windows gives exactly the moments of the real points | `make test` |
| unit and top-level tests | all pass | 118 passed, 0 failed: the unit, feedline and top-level tests of both builds, with the model self-tests | `make test` |
| feedline results (every I and Q of every window) against the bit-exact model | exact | exact in every feedline test | `make test` |
| NCO spurs, FFT of the feedline's LO read through the mixer | at least 84 dB below the tone | worst spur 97 to 99 dB below, ten FREQ values including 2^32/3 and 2^32/8 | `make test` |
| mutants, one-line faults across the units (deliberate test bugs in copies) | every one killed or proved equivalent, at most two waived | 58 rows, 3 removed as their lines are gone: 50 killed, 3 proved equivalent, 2 waived | `make mutants`, `make mutants-equiv` |
| formal proofs of round order, frame checks and the swap | proved at small sizes, a bounded proof states its depth | 4 of 4 pass in 34 s: round order and drops to 27 cycles, frame checks and output FIFO to 43, the swap in both builds' forms unbounded; the round buffer and the progress bound are not proved (see known issues) | `make formal` |
| line and branch coverage of rtl/ by every test in Verilator, per build and whole, and the test plan's cover points | 90% of lines and 90% of branches in each; every cover point | not measured over the whole list (see known issues); a partial run of 10 ADC top-level tests and all unit tests gave 99.4% of the ADC build's lines (1,766 of 1,776) and 98.7% of its branches (888 of 900), and 58 of its 75 cover points; no IQ top-level test ran | `make coverage` |
| IQ build setup slack at 600 MHz, slow corner, layout estimate | no negative slack | +146 ps | `make synth` |
| IQ build setup slack at 600 MHz, slow corner, ideal clock and fan-out wires | no negative slack | +38.8 ps | `make synth` |
| IQ build cells, registers, area | none set | 157,197 cells, 38,320 registers, 74,008.4 um2 | `make synth` |
| ADC build setup slack at 600 MHz, slow corner, layout estimate | no negative slack | +144 ps | `make synth-adc` |
| ADC build setup slack, ideal clock and fan-out wires | no negative slack | +42.8 ps | `make synth-adc` |
| ADC build cells, registers, area | none set | 1,468,786 cells, 234,104 registers, 263,639.5 um2 | `make synth-adc` |
| feedline setup slack at 600 MHz, slow corner, layout estimate | no negative slack | +136 ps | `make synth-fe` |
| feedline setup slack, ideal clock and fan-out wires | no negative slack | +45.5 ps | `make synth-fe` |
| feedline cells, registers, area | none set | 252,189 cells, 28,863 registers, 39,072.9 um2 | `make synth-fe` |
| IQ build at 32 channels (`zq_iq_top_reduced`, 219,014 cells, 111 macros) after detailed route: setup and hold at the slow (WC) and fast (BC) corners | no negative slack, no router violation, routed netlist equal to RTL | setup +183.5 ps WC, +754.8 ps BC; hold +42.6 ps WC, +15.4 ps BC; 0 violations, 0 unrouted nets; equivalence not proved (check stopped, see known issues) | `make pnr` |
| one feedline with its first tone (`zq_adc_feedline_reduced`, 40,037 cells, both kernel macros), the same checks | the same | setup +336.1 ps WC, +624.7 ps BC; hold +56.5 ps WC, +20.3 ps BC; 0 violations, 0 unrouted nets; equivalence not proved (budget ran out, see known issues) | `make pnr` |
| trigger selection (1,700 cells), the same checks | the same | setup +151.9 / +415.8 ps, hold +64.0 / +44.7 ps (WC / BC); 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| trigger expander (16,810 cells), the same checks | the same | setup +199.0 / +442.4 ps, hold +32.7 / +33.3 ps; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| record join (23,483 cells), the same checks | the same | setup +565.4 / +617.9 ps, hold +35.9 / +33.7 ps; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| parameter flops of one ADC lane (30,692 cells), the same checks | the same | setup +714.5 / +965.8 ps, hold +37.2 / +35.0 ps; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| lane merge (27,253 cells, 20 macros), the same checks | the same | setup +329.9 / +515.1 ps, hold +38.9 / +22.9 ps; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| ADC register file (14,823 cells), the same checks | the same | setup +248.8 / +470.6 ps, hold +52.5 / +23.1 ps; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| synthesized IQ netlist: one top-level test, and a reset from unknown values | the test passes; every control output known after reset | `top_smoke` passes on the netlist with the cell models; control outputs known 64 cycles after reset; the ADC netlist was not run | `make gate-iq` |

The block is over 40,000 cells, so `make pnr` takes it at reduced sizes and
unit by unit, from one configuration (`syn/pnr_config.mk`) and one
constraints file (`syn/zq_iq.sdc`), with separate minimum and maximum delays
on every port. The IQ build is laid out whole with 32 channels instead of 256
(a wrapper top in `syn/` that changes only the channel count), so the
classifier lane, the detector assembler, the tagger, the epoch, the register
file and the statistics are placed and timed together. The feedline front end
is laid out whole with only its first tone brought out (the other seven get
zero settings and are removed by synthesis), with the real sample ingress,
integrator control and both kernel SRAM macros. The ADC build's own units
(trigger selection, expander, record join, one lane's parameter flops, lane
merge and the ADC register file) are laid out one by one. The ADC top, the
ADC lane section and the ADC configuration of the core are in no layout,
because the tone and feedline counts are package constants that a wrapper
cannot reduce, so the wires between those units are timed only by the port
delays.

The layouts ran on the RTL of the day's earlier merges, before the swap-late
records and the statistics' select copies reached main, and the classifier
lane and the assembler were not rerun as units of their own. The synthesis
figures come from one run each at two or three threads, on the final RTL for
the IQ build and the feedline, and for the ADC build on the merged RTL just
before the statistics' select copies. The ideal-clock figure of a run has
been seen to move by 100 ps or more between runs of nearly the same RTL (see
`doc/known_issues.rst`).
