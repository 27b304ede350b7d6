# Zapateado-QRD

Release 1.0. Zapateado-QRD is a multiplexed qubit readout discriminator for ASAP7 at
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
  16-bit I and Q. The kernel SRAMs keep their taps through a reset, even one
  that cuts a firmware write.
- ADC build integration: bank, range verdict and highest round decided at
  trigger acceptance for four triggers per cycle, a trigger expander that
  tags one tone per clock with window entries ahead of OVERRUN entries,
  window records joined with the kernel filter's output at window end, four
  lanes with both parameter banks in flops, a round-robin merge, and records
  that carry a generation so that late records never land in a reused slot.
  OVERRUN records wait for room in their lane's merge FIFO and for credit at
  the expander, so no queue on the record path can overflow and the trigger
  ready carries the backpressure.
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
  recover within two triggers. A feedline whose triggers keep missing the
  window (16 consecutive late or out-of-range lead entries) is named in
  `OUT_OF_STEP`, so firmware can restart the run.
- Calibration statistics on the classified records (the merged stream in the
  ADC build): 48-bit saturating moments per channel and prepared state, a
  64 x 64 histogram of one channel, and a 1,024-record capture buffer, all at
  one record per clock, with freeze, clears and counted overflows.
- AXI4-Lite register file with a C header (`sw/zq_regs.h`). `VERSION`
  (0x0030) reads 0x0000_0100, release 1.0.

The ports, registers and rules are specified in `doc/interface.rst`. The
review of the plan is in `doc/design_review.rst`, the verification notes and
proof list in `doc/verification.rst`, and the open items in
`doc/known_issues.rst`.

## Use

```
make lint        # Verilator -Wall and slang on the IQ build, the ADC build and the feedline
make elab        # elaboration check of all three: no latch, loop, undriven or multiply driven net
make test        # model self-tests, unit and top-level tests; ends with "N passed, N failed"
make mutants     # planted one-line faults against the unit tests
make mutants-equiv  # SymbiYosys proofs of the mutants recorded as equivalent
make formal      # SymbiYosys proofs and cover tasks of the round queue, frame emitter, round buffer and swap
make formal-long # the unbounded frame proof and the round buffer's tasks a cycle deeper (about 30 minutes, outside CI)
make coverage    # every test in Verilator: line and branch coverage of rtl/, and the cover points
make coverage-ci # the same on the shorter list of dv/tests/coverage_ci.list
make sweep       # the random top-level tests over many seeds, in the simulator and Verilator (outside CI)
make accuracy-adc  # ADC build LLRs at the requirements' size, 100,000 records per seed (outside CI)
make synth       # synthesis of the whole IQ build at 600 MHz, ASAP7 slow corner
make synth-fe    # synthesis of one ADC feedline front end, the same corner
make synth-adc   # synthesis of the whole ADC build, the same corner
make equiv       # each build's synthesized netlist proved equal to its RTL, unit by unit (equiv-iq, equiv-adc)
make pnr         # place and route of the reduced IQ build, one reduced feedline and the units below
make gate        # a top-level test and a reset from unknown values on each build's synthesized netlist
```

The test command is `make test`. `bash .ci/run` installs what the checks
need and runs lint, elab, test, the mutants, the proofs of the equivalent
mutants, `make formal` and, last, `make coverage-ci`, and prints its own CPU
time at the end. `make coverage` runs the whole test list in Verilator and is
not in CI. On the release RTL it took 86 minutes with three jobs
(`JOBS=3`) on a shared machine of 8 cores, every bench built from scratch.
`make coverage-ci` runs every unit test and a shorter list of top-level
tests (`dv/tests/coverage_ci.list`) with the same thresholds. The
last clean-clone run of `bash .ci/run` with an empty HOME, on the present RTL,
took 5,927 CPU s (21 minutes on a machine of 8 cores with nothing else
running) and passed every step: lint, elab, `make test` (163 passed), the
mutants, their proofs, `make formal` and `make coverage-ci` (86 tests, 99.1%
of lines and 98.0% of branches in the IQ build, 99.3% and 98.4% in the ADC
build, 99.3% and 98.5% in the whole of `rtl/`, every cover point reached).
Verilator and the other EDA tools come with the machine. The tools behind
each step, their versions and their options are listed in `tools/README.rst`.

## Measured results

Every figure below was measured on the release RTL unless its row says
otherwise. The last changes to synthesized logic were the lane merge's
OVERRUN hold (record join, trigger expander, lane merge and their wiring in
the core and the ADC top) and the kernel tap store's reset at clock edges.
After them every synthesis, equivalence and gate-level target was run again,
and the layouts of the reduced IQ build, the reduced feedline, the trigger
expander, the record join and the lane merge. The trigger select, the
parameter flops, the ADC register file, the lane and the assembler hold none
of the changed modules, so their layouts stand. Rows marked "before the
repairs" were measured on the RTL before those two changes. The round
buffer's slot checks changed since, in its simulation-only section, which
synthesis does not read, so the synthesis, layout, equivalence and
gate-level figures stand and were not run again.

| figure | target | measured | make target |
|---|---|---|---|
| feedback latency from point acceptance, IQ build | at most 24 cycles, on every shot | 24 cycles on every shot | `make test` |
| feedback latency from a window's last sample at the ADC port, ADC build | at most 48 cycles, on every shot | 35 cycles plus the tone's place in the window, 42 at most (eighth tone), on every window record of every ADC test | `make test` |
| feedback latency of OVERRUN records from trigger acceptance, ADC build | at most 1,024 cycles (the specification's bound) | at most 554 cycles, with all four trigger ports stuck | `make test` |
| input rate | one point per clock | one point per clock while enabled | `make test` |
| LLR error against the double-precision model, where its magnitude is under 15 nat | at most 1 LSB | worst 0.56 LSB, no miss, in 4 runs of 100,032 shots (2 and 3 states, condition numbers 1 to 100) | `make test` |
| the same LLRs checked independently with SciPy | at most 1 LSB | worst 0.56 LSB, no miss | `make test` |
| hard decision against LLR sign | always agrees | agrees on every record | `make test` |
| ADC build LLRs against the double-precision model, where its magnitude is under 15 nat | at most 1 LSB, 100,000 shots per seed | before the repairs, which leave the lanes' datapath as it was: worst 0.540 LSB, no miss, in four runs of 102,400 classified records (2 and 3 states, two seeds each), of which 34% to 42% are under 15 nat | `make accuracy-adc` |
| calibration statistics (moments, histogram bins, capture) against the model | exact | exact at the end of every IQ top-level test and of the ADC statistics and model tests | `make test` |
| unit and top-level tests | all pass | 163 passed, 0 failed, after the model self-tests | `make test` |
| feedline results (every I and Q of every window) against the bit-exact model | exact | exact in every feedline test | `make test` |
| NCO spurs, FFT of the feedline's LO read through the mixer | at least 84 dB below the tone | worst spur 97 to 99 dB below, ten FREQ values including 2^32/3 and 2^32/8 | `make test` |
| random top-level settings over 40 seeds, simulator | all pass | before the repairs, all eight settings over seeds 1 to 20 (160 runs), no failure, and seeds 21 to 40 not run; on earlier trees seeds 1 to 40 (320 runs) gave 5 failures, two faults of the reference model (seeds 30 and 14, and seeds 38 and 40 pass with the second fix) and one assertion too strict (seed 26), all fixed, with seeds 14, 26 and 30 kept as fixed lines | `make sweep` |
| random top-level settings, Verilator | all pass | before the repairs, all eight settings over seeds 1 to 3 and 35 to 40 (72 runs), no failure; seeds 4 to 34 ran only with the ADC model before it kept the timer interval open, with 2 failures of that model's earliest timer expiry, which pass with the present model | `make sweep` |
| mutants, one-line faults across the units (deliberate test bugs in copies) | every one killed or proved equivalent, at most two waived | 67 rows, 4 removed as their lines are gone: 57 killed, 4 proved equivalent, 2 waived | `make mutants`, `make mutants-equiv` |
| formal proofs, bounded depths stated | proved at small sizes | 16 tasks pass: round order and drops unbounded, frame checks and head bound to 43 cycles, no round named before its handover to 27; the round buffer at 4 slots of 2 words, its slot rules and the ADC build's rule that a record of a slot's owner is written unbounded, its write, arrival and abandoned-record rules to 12 cycles (ADC) and 7 (IQ), with any number of rounds in flight; the swap unbounded in both builds; every cover of the five cover tasks reached | `make formal` |
| frame checks and head bound unbounded, round buffer rules one cycle deeper | proved | frame proof passes in 561 s, on the round queue as it is now; round buffer tasks pass at 13 cycles (ADC) and 8 (IQ), on the present RTL | `make formal-long` |
| line and branch coverage, IQ build | 90% each | before the repairs, 99.2% of lines, 98.3% of branches, over the whole test list with all 138 tests passing; 99.1% and 98.0% over the CI list of 86 tests on the present RTL | `make coverage`, `make coverage-ci` |
| line and branch coverage, ADC build | 90% each | 99.4% of lines, 98.7% of branches, the same run; 99.3% and 98.4% over the CI list | `make coverage`, `make coverage-ci` |
| line and branch coverage, whole of rtl/ | 90% each | 99.4% of lines, 98.7% of branches, the same run; 99.3% and 98.5% over the CI list | `make coverage`, `make coverage-ci` |
| cover points of the test plan | every one reached | IQ 40 of 40, ADC 75 of 75 in the full run before the repairs, and the same in the last CI run on the present RTL | `make coverage`, `make coverage-ci` |
| IQ build setup slack at 600 MHz, slow corner | no negative slack | +23.9 ps with an ideal clock, +135 ps by the layout estimate | `make synth` |
| IQ build cells, registers, area | none set | 165,772 cells, 40,529 registers, 75,211.1 um2 | `make synth` |
| ADC build setup slack, the same corner | no negative slack | +27.7 ps with an ideal clock, +165 ps by the layout estimate | `make synth-adc` |
| ADC build cells, registers, area | none set | 1,454,830 cells, 233,101 registers, 262,112.3 um2 | `make synth-adc` |
| feedline setup slack, the same corner | no negative slack | +23.5 ps with an ideal clock, +133 ps by the layout estimate | `make synth-fe` |
| feedline cells, registers, area | none set | 254,282 cells, 29,896 registers, 39,402.9 um2 | `make synth-fe` |
| synthesized netlists equal to the RTL | proved | every unit of both builds proved (exit 0), the ADC build cut into 9 units and the IQ build into its top and the reset synchronizer's cell; each build's list run as one target | `make equiv-iq`, `make equiv-adc` |
| synthesized IQ netlist | one top-level test passes; every control output known after reset | `top_smoke` passes (328 records, 40 frames); all 8 control outputs known 64 cycles after reset from unknown values | `make gate-iq` |
| synthesized ADC netlist | the same | `adc_smoke` passes (512 records, 20 frames); all 14 control outputs known | `make gate-adc` |

## Layout

The block is over 40,000 cells, so `make pnr` takes it at reduced sizes and
unit by unit, from one configuration (`syn/pnr_config.mk`) and one
constraints file (`syn/zq_iq.sdc`), with separate minimum and maximum delays
on every port. The IQ build is laid out whole with 32 channels instead of 256
(a wrapper top in `syn/` that changes only the channel count). The feedline
front end is laid out whole with only its first tone brought out (the other
seven get zero settings and are removed), with the real sample ingress,
integrator control and both kernel SRAM macros. The ADC build's own units,
the lane and the assembler are laid out one by one. Each routed netlist is
proved equal to its RTL in two steps, the synthesized netlist against the RTL
and the routed netlist against the synthesized one.

| unit (`make pnr-unit PNR_UNIT=...`) | cells | macros | setup WC / BC | hold WC / BC | router | equal to RTL |
|---|---|---|---|---|---|---|
| `zq_iq_top_reduced` (IQ build, 32 channels) | 226,663 | 111 | +263.1 / +756.1 ps | +42.0 / +15.5 ps | 0 violations, 0 unrouted | proved |
| `zq_adc_feedline_reduced` (one feedline, first tone) | 40,549 | 2 | +311.9 / +624.6 ps | +54.0 / +19.8 ps | 0, 0 | proved |
| `zq_trig_select` | 1,718 | 0 | +139.9 / +415.5 ps | +61.9 / +44.6 ps | 0, 0 | proved |
| `zq_trig_expander` | 16,957 | 0 | +190.6 / +438.8 ps | +30.7 / +32.4 ps | 0, 0 | proved |
| `zq_record_join` | 18,073 | 0 | +551.4 / +611.5 ps | +34.2 / +33.7 ps | 0, 0 | proved |
| `zq_param_flops` | 30,692 | 0 | +714.5 / +965.8 ps | +37.2 / +35.0 ps | 0, 0 | proved |
| `zq_lane_merge` | 24,944 | 20 | +416.4 / +592.8 ps | +45.1 / +27.8 ps | 0, 0 | proved |
| `zq_regfile_adc` | 14,703 | 0 | +239.9 / +464.7 ps | +50.7 / +29.7 ps | 0, 0 | proved |
| `zq_lane` | 44,976 | 0 | +179.0 / +540.2 ps | +43.8 / +18.2 ps | 0, 0 | proved |
| `zq_detector_assembler` | 45,010 | 70 | +286.3 / +502.3 ps | +48.0 / +13.2 ps | 0, 0 | proved |

The reduced feedline's sign-off report traces every input pin of both kernel
SRAM macros back through logic to the flops that drive it (1,142 flops), and
none of them has an asynchronous clear or preset, so a reset cannot move a
kernel macro's write pins inside a cycle. The report fails a layout that has
one.

The reset synchronizer's cell is kept whole by synthesis and proved as a unit
of its own, and it is a black box in the check of every part that holds it.
The lane and the assembler are taken in the IQ build's configuration.

Every shipped module and the layout that holds it:

| layout | modules |
|---|---|
| `zq_iq_top_reduced` | zq_iq_top, zq_iq_ingress, zq_iq_lanes, zq_param_bank, zq_param_read, zq_core, zq_regfile, zq_channel_map, zq_counters, zq_regfile_stats, zq_shot_tagger, zq_tagger_lookup, zq_tagger_window, zq_tagger_timer, zq_tagger_handover, zq_time_counter, zq_epoch, zq_lane, zq_likelihood, zq_llr, zq_maxstar_table, zq_feedback, zq_detector_assembler, zq_round_buffer, zq_round_queue, zq_frame_emitter, zq_boxplus, zq_boxplus_table, zq_prev_store, zq_axis_skid, zq_cal_stats, zq_stat_moments, zq_stat_hist, zq_stat_capture, zq_stat_store, zq_stat_read, zq_fifo, zq_ram_1p, zq_ram_1r1w, zq_reset_sync, zq_sync_cell, zq_split_add |
| `zq_adc_feedline_reduced` | zq_adc_feedline, zq_sample_ingress, zq_nco_mixer, zq_mix_tone, zq_nco, zq_nco_table, zq_integrator, zq_kernel_filter, zq_kernel_taps, zq_kernel_tone |
| ADC unit layouts | zq_trig_select, zq_trig_expander, zq_record_join, zq_param_flops (with zq_param_read), zq_lane_merge, zq_regfile_adc |
| IQ-configured unit layouts | zq_lane, zq_detector_assembler |
| in no layout | zq_adc_top, zq_adc_lanes and zq_tagger_out_of_step (ADC build only), because at full size they are far over 40,000 cells and the tone and feedline counts are package constants, so no reduced ADC build can be set from a wrapper. The ADC-configured forms of the shared modules (the core, the tagger with its out-of-step counts, the epoch, the lanes, the assembler and the statistics) are laid out only in their IQ configuration, so the wires between the ADC units are timed only by the port delays. |

`zq_reset_seen` holds only simulation checks, and `zq_pkg` and
`zq_macro_pkg` are packages. The layout runs (`make pnr-unit`) took 1.4 to
22.9 minutes each with two cores (one for the lane and the assembler).
`make gate` runs with the cell models' timing paths off, so it checks
function and reset, not timing.
