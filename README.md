# Zapateado-QRD

Zapateado-QRD is a multiplexed qubit readout discriminator for ASAP7 at
600 MHz. It turns integrated IQ points into 8-bit log-likelihood ratios
(LSB 1/8 nat), hard decisions on a fixed-latency feedback port, and soft
detector frames for a belief-propagation decoder, and it accumulates
calibration statistics. This repository holds the IQ build (`zq_iq_top`, 256
qubits, one point per clock) and the front end of one ADC feedline
(`zq_adc_feedline`, four 14-bit samples per clock, eight tones), which is
built and tested as a unit of its own. The ADC build's top is not built yet
(see `doc/known_issues.rst`).

```
 s_axis_iq (64-bit points)                       s_axil (AXI4-Lite)
        |                                                |
  zq_iq_ingress                                     zq_regfile --- channel map, static config,
        |                                                |         counters, parameter window,
  zq_shot_tagger ---- zq_epoch (bank swap)               |         statistics registers
   |        |                                       zq_param_bank (2 banks x 3 states, SRAM)
   |        | closed rounds + arrival masks              |
   |   zq_lane: parameter read -> zq_likelihood -> zq_llr
   |        |                         |
   |        |                   zq_feedback ------------------------> fb_o (hard decision, LLR)
   |        |                         |
   |        |                   zq_cal_stats: moments, 64 x 64 histogram, capture buffer
   |        v
   +--> zq_detector_assembler: round slots, waiting queue, boxplus emitter, frame FIFO
                   |
            m_axis_det (64-bit detector, final and gap frames)

 ADC feedline front end (zq_adc_feedline, one per feedline in the ADC build)
   adc samples, triggers -> zq_sample_ingress -> zq_nco_mixer -> zq_integrator -> zq_kernel_filter
                                 |  (window control per word)                        |
                           trigger entries                          eight tones' I and Q per window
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
- Calibration statistics on the classified records: 48-bit saturating moments
  per channel and prepared state, a 64 x 64 histogram of one channel, and a
  1,024-record capture buffer, all at one record per clock, with freeze,
  clears and counted overflows.
- ADC feedline front end: trigger port with ready, window start at any sample
  of the word after an alignment delay, OVERRUN of overlapping windows,
  phase-coherent NCOs with a quarter-wave table and interpolation, 32 complex
  mixes per clock, boxcar decimation (D 4 to 64) and complex kernels of 1 to
  256 taps in two banks of SRAM, with output shift to 16-bit I and Q.
- AXI4-Lite register file with a C header (`sw/zq_regs.h`).

The ports, registers and rules are specified in `doc/interface.rst`. The
review of the plan is in `doc/design_review.rst` and the open items in
`doc/known_issues.rst`.

## Use

```
make lint      # Verilator -Wall and slang on the IQ build and the ADC feedline
make elab      # elaboration check of both: no latch, loop, undriven or multiply driven net
make test      # model self-tests, unit and top-level tests; ends with "N passed, N failed"
make mutants   # planted one-line faults against the unit tests
make mutants-equiv  # SymbiYosys proofs of the mutants recorded as equivalent
make coverage  # top-level tests in Verilator, line and branch coverage of rtl/
make synth     # synthesis of the whole IQ build at 600 MHz, ASAP7 slow corner
make synth-fe  # synthesis of one ADC feedline front end, the same corner
make pnr       # place and route of the lane, the assembler and the feedline's units, one at a time
```

`bash .ci/run` installs what the checks need and runs lint, elab, test,
mutants and the proofs of the equivalent mutants. The tools behind each step,
and their versions, are listed in `tools/README.rst`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| feedback latency from point acceptance | at most 24 cycles, on every shot | 24 cycles on every shot | `make test` |
| input rate | one point per clock | one point per clock while enabled | `make test` |
| LLR error against the double-precision model, where its magnitude is under 15 nat | at most 1 LSB | worst 0.56 LSB, no miss, in 4 runs of 100,032 shots (2 and 3 states, condition numbers 1 to 100) | `make test` |
| the same LLRs checked independently with SciPy | at most 1 LSB | worst 0.56 LSB, no miss | `make test` |
| hard decision against LLR sign | always agrees | agrees on every record | `make test` |
| unit and top-level tests | all pass | 72 passed and 1 known failing (`top_random_6`, see known issues) of the unit, feedline and top-level tests, and the model self-tests | `make test` |
| feedline results (every I and Q of every window) against the bit-exact model | exact | exact in every feedline test | `make test` |
| NCO spurs, FFT of the feedline's LO read through the mixer | at least 84 dB below the tone | worst spur 97 to 99 dB below, ten FREQ values including 2^32/3 and 2^32/8 | `make test` |
| mutants, one-line faults across the units | every one killed or proved equivalent, at most two waived | 44 rows: 40 killed, 2 proved equivalent, 2 waived | `make mutants`, `make mutants-equiv` |
| line and branch coverage of rtl/ by the top-level tests | 90% each | 99.1% of lines (1,162 of 1,172), 98.8% of branches (478 of 484), 30 tests, measured before the statistics, the tagger split and the split adds, not rerun since | `make coverage` |
| IQ build setup slack at 600 MHz, slow corner, layout estimate | no negative slack | +27 ps | `make synth` |
| IQ build setup slack at 600 MHz, slow corner, ideal clock and fan-out wires | no negative slack | -31.0 ps, missed (see known issues) | `make synth` |
| IQ build cells, registers, area | none set | 149,709 cells, 37,438 registers, 72,968.3 um2 | `make synth` |
| feedline setup slack at 600 MHz, slow corner, layout estimate | no negative slack | +28 ps | `make synth-fe` |
| feedline setup slack, ideal clock and fan-out wires | no negative slack | -89.5 ps, missed (see known issues) | `make synth-fe` |
| feedline cells, registers, area | none set | 182,835 cells, 21,395 registers, 30,882.5 um2 | `make synth-fe` |
| classifier lane after detailed route: setup and hold at the slow (WC) and fast (BC) corners | no negative slack, no router violation, routed netlist equal to RTL | setup +217.0 ps WC, +575.0 ps BC; hold +46.2 ps WC, +20.9 ps BC; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| detector assembler after detailed route, the same checks | the same | setup +277.6 ps WC, +483.9 ps BC; hold +40.0 ps WC, +10.1 ps BC; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| feedline sample ingress after detailed route, the same checks | the same | setup +305.2 ps WC, +621.8 ps BC; hold +37.0 ps WC, +22.7 ps BC; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| one tone's oscillator and mixers (`zq_mix_tone`), the same checks | the same | setup +91.1 ps WC, +658.0 ps BC; hold +46.3 ps WC, +31.2 ps BC; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
| feedline integrator, the same checks | the same | setup +102.3 ps WC, +658.8 ps BC; hold +58.3 ps WC, +33.1 ps BC; 0 violations, 0 unrouted nets; proved equal | `make pnr` |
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
oscillator and mixers (15,761), the integrator (11,394), the kernel taps with
the two 256 x 256 kernel SRAM macros (4,196 cells), and one tone's kernel
multiply-accumulate (6,945). The feedline holds eight copies of `zq_mix_tone`
and eight of `zq_kernel_tone`, one per tone, and the other seven of each are
copies of the one placed. The 357 registers between the units are placed in
none of them. They are the mixer bank's control and sample delay lines, the
kernel filter's boxcar control and output shifts, and the feedline's tail
counts.
