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
  mixes parameter sets.
- Detector frames in round order with min-sum boxplus against the previous
  round, final-round frames with data LLRs, head drop with gap frames under
  decoder backpressure, and resynchronisation after a link outage.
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
make synth     # synthesis of the whole IQ build at 600 MHz, ASAP7 slow corner
make synth-fe  # synthesis of one ADC feedline front end, the same corner
make synth-adc # synthesis of the whole ADC build, the same corner
make pnr       # place and route of the lane, the assembler and the feedline's units, one at a time
```

`bash .ci/run` installs what the checks need and runs lint, elab, test,
mutants, the proofs of the equivalent mutants and the formal proofs, which are
listed with their sizes and depths in `doc/verification.rst`. The tools behind each step,
and their versions, are listed in `tools/README.rst`.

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
| ADC build LLRs against the double-precision model, where its magnitude is under 15 nat | at most 1 LSB | no miss over 19,200 classified records of 2-state and 19,200 of 3-state mixtures (`adc_accuracy_2`, `adc_accuracy_3`); the share under 15 nat was not measured | `make test` |
| calibration statistics (moments, histogram bins, capture) against the model | exact | exact at the end of every IQ top-level test, and in `adc_stats` and `adc_model_random` of the ADC build (its capture compared as a set, as the merge order is free), whose calibration run with one OVERRUN trigger in about a hundred windows gives exactly the moments of the real points | `make test` |
| unit and top-level tests | all pass | 108 passed and 1 known failing (`top_random_6`, see known issues) of the unit, feedline and top-level tests of both builds, and the model self-tests | `make test` |
| feedline results (every I and Q of every window) against the bit-exact model | exact | exact in every feedline test | `make test` |
| NCO spurs, FFT of the feedline's LO read through the mixer | at least 84 dB below the tone | worst spur 97 to 99 dB below, ten FREQ values including 2^32/3 and 2^32/8 | `make test` |
| mutants, one-line faults across the units | every one killed or proved equivalent, at most two waived | 58 rows, 2 removed as their lines are gone: 51 killed, 3 proved equivalent, 2 waived | `make mutants`, `make mutants-equiv` |
| formal proofs of round order, frame checks and the swap | proved at small sizes, a bounded proof states its depth | 4 of 4 pass in 34 s: round order and drops to 27 cycles, frame checks and output FIFO to 43, the swap in both builds' forms unbounded; the round buffer and the progress bound are not proved (see known issues) | `make formal` |
| line and branch coverage of rtl/ by every test in Verilator, per build and whole, and the test plan's cover points | 90% of lines and 90% of branches in each; every cover point | not measured over the whole list (see known issues); a partial run of 10 ADC top-level tests and all unit tests gave 99.4% of the ADC build's lines (1,766 of 1,776) and 98.7% of its branches (888 of 900), and 58 of its 75 cover points; no IQ top-level test ran | `make coverage` |
| IQ build setup slack at 600 MHz, slow corner, layout estimate | no negative slack | +18 ps | `make synth` |
| IQ build setup slack at 600 MHz, slow corner, ideal clock and fan-out wires | no negative slack | -40.6 ps, missed (see known issues) | `make synth` |
| IQ build cells, registers, area | none set | 154,300 cells, 37,920 registers, 73,574.3 um2 | `make synth` |
| ADC build setup slack at 600 MHz, slow corner, layout estimate | no negative slack | +52 ps | `make synth-adc` |
| ADC build setup slack, ideal clock and fan-out wires | no negative slack | -25.2 ps on three endpoints (a lane product and two kernel sums), missed (see known issues) | `make synth-adc` |
| ADC build cells, registers, area | none set | 1,418,430 cells, 228,372 registers, 257,599.2 um2 | `make synth-adc` |
| feedline setup slack at 600 MHz, slow corner, layout estimate | no negative slack | +6 ps | `make synth-fe` |
| feedline setup slack, ideal clock and fan-out wires | no negative slack | -236.9 ps, missed (see known issues) | `make synth-fe` |
| feedline cells, registers, area | none set | 244,627 cells, 27,887 registers, 38,210.3 um2 | `make synth-fe` |
| classifier lane after detailed route: setup and hold at the slow (WC) and fast (BC) corners | no negative slack, no router violation, routed netlist equal to RTL | setup +217.0 ps WC, +575.0 ps BC; hold +46.2 ps WC, +20.9 ps BC; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| detector assembler after detailed route, the same checks | the same | setup +277.6 ps WC, +483.9 ps BC; hold +40.0 ps WC, +10.1 ps BC; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| feedline sample ingress after detailed route, the same checks | the same | setup +305.2 ps WC, +621.8 ps BC; hold +37.0 ps WC, +22.7 ps BC; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| one tone's oscillator and mixers (`zq_mix_tone`), the same checks | the same | setup +307.2 ps WC, +835.4 ps BC; hold +46.8 ps WC, +28.5 ps BC; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| feedline integrator, the same checks | the same | setup +162.6 ps WC, +688.6 ps BC; hold +61.0 ps WC, +42.2 ps BC; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| kernel taps with the two kernel SRAM macros, the same checks | the same | setup +594.8 ps WC, +906.5 ps BC; hold +65.9 ps WC, +20.4 ps BC; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| one tone's kernel multiply-accumulate (`zq_kernel_tone`), the same checks | the same | setup +293.1 ps WC, +1004.1 ps BC; hold +51.3 ps WC, +26.5 ps BC; 0 violations, 0 unrouted nets; proved equal | `make pnr` |

The block is over 40,000 cells, so `make pnr` takes the classifier lane
(40,019 cells after routing) and the detector assembler (36,176 cells and 70
register-file macros) as units of their own, from one configuration and one
constraints file. The register-file macros are placed so that their M4 pins
sit halfway between M5 tracks (`syn/pnr_macro_pins.tcl`).

The feedline front end is also far over 40,000 cells, so `make pnr` takes it
unit by unit from the same configuration and constraints file, and each
unit's ports take the same input and output delays as the block's own. The
units are the sample ingress (3,536 cells after routing), one tone's
oscillator and mixers (22,648), the integrator (11,715), the kernel taps with
the two 256 x 256 kernel SRAM macros (4,196 cells), and one tone's kernel
multiply-accumulate (6,945). The feedline holds eight copies of `zq_mix_tone`
and eight of `zq_kernel_tone`, one per tone, and the other seven of each are
copies of the one placed. The 357 registers between the units are placed in
none of them. They are the mixer bank's control and sample delay lines, the
kernel filter's boxcar control and output shifts, and the feedline's tail
counts.

The ADC build's four lanes are copies of the classifier lane placed above.
Its own new units (the trigger path, the record joins, the parameter flops
and the lane merge) are not yet taken to a layout. The synthesis figures come
from one run each, at two threads for the IQ build and at four for the
others. The ideal-clock figure of a run has been seen to move by 100 to 200 ps
between runs of nearly the same RTL (see `doc/known_issues.rst`).
