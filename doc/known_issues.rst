Known issues
============

This list holds every failing test, missed target and feature not yet built,
and the weaknesses we know of, each with its reason. Work lands with these
open; a release closes them.

Features not built
------------------

* ``make coverage`` reports line and branch coverage of the IQ build's
  top-level tests in Verilator. The ADC build's testbench, the unit
  testbenches and the test plan's cover points are not part of that run, and
  it has not been rerun since the statistics and the ADC build were added.
* ``make equiv`` of the whole block has not been run, and CI runs neither
  ``make coverage`` nor ``make pnr``. ``make pnr`` takes the feedline unit by
  unit, and the 357 registers between its units are placed in none of them,
  so the wires across unit boundaries are timed only by the port delays. The
  ADC build's own units (trigger path, record joins, parameter flops, merge)
  are not taken to a layout. No SymbiYosys proof of the round buffer or the
  swap has been written yet. The properties are written as concurrent
  assertions in the RTL and run in every simulation.
* Now that every unit runs at the top level, CI should also run coverage and
  formal proofs. It runs lint, elab, the tests, the mutants and the mutant
  proofs only.

Missed targets
--------------

* ``make synth`` of the IQ build meets 600 MHz by its layout estimate (+18 ps)
  but not with an ideal clock and fan-out wires (-40.6 ps, on the lane's
  likelihood products, below). The statistics' worst path there is +48.5 ps,
  on the high half of the moments' saturating add, which missed by 28.0 ps
  before the add was restructured. The moments' products now take three
  stages, because whole byte products in one stage missed by up to 93.7 ps in
  one run.
* ``make synth-adc`` of the ADC build meets 600 MHz by its layout estimate
  (+52 ps) but not with an ideal clock and fan-out wires (-25.2 ps on three
  endpoints: a product of a lane's likelihood stage, and two sums of a kernel
  tone). The first run, before the feedline's mixer, oscillator and
  integrator were restructured and the trigger path registered, missed by
  171 ps (layout estimate) and 356 ps (ideal clock). The restructuring added
  about 13% of area to the ADC build.
* ``make synth-fe`` of one feedline as a top of its own meets 600 MHz by its
  layout estimate (+6 ps) but not with an ideal clock (-236.9 ps, from the
  mixer's window control register to the integrator's sums). The same
  feedline logic shows at most -10 ps inside the ADC build's run. The window
  control comes from one register that fans out to every tone's integrator;
  per-tone copies registered a cycle earlier would need a new port between
  the mixer and the integrator, which was not done. The feedline's area grew
  by about 22% with the restructuring above.
* The lane's likelihood products miss with an ideal clock in both builds
  (about -25 to -140 ps across runs of the lane alone and of the builds),
  while the layout estimate and the lane's layout meet. A Booth-digit variant
  gained about 30 ps in a trial and was not kept.

Failing tests
-------------

* ``top_swap_unmapped``, ``top_swap_late_flood``, ``top_random_4`` and
  ``top_random_6`` fail until the design
  takes the swap rule of the specification (Parameter banks and the swap).
  A LATE record of a round below ``R_swap`` that takes its bank once the
  window base has reached ``R_swap`` must be swap-late, and the swap must then
  complete by ``X + 1``. The design still classifies such records on the old
  bank and waits for them, so a stream of them holds the swap pending. All
  four are listed in ``dv/tests/known_failing.list``.

* ``adc_resync`` and ``adc_swap_late`` need the specification's
  resynchronisation pairs per feedline and its swap-late triggers, which the
  design does not follow yet. ``adc_model_random_N`` fails for the same
  reason, because its jumps resynchronise by the new pairs in the model and
  by any two out-of-range entries in the design. All are listed in
  ``dv/tests/known_failing.list`` with the reason "needs the new rule". With
  ``+old_rules``, which gives the model the rules the design follows,
  ``adc_far_trigger``, ``adc_stuck_trigger``, ``adc_registers``,
  ``adc_model_random_3`` and ``adc_random`` with seeds 1 and 2 were run
  against the design and passed. ``adc_random_N`` and ``adc_far_trigger``
  send their far triggers so that both rules resynchronise alike, and pass
  with either.

The coverage run in Verilator (``make coverage``), whose random streams
differ from the simulator's and so give other scenarios for the same seeds,
found these:

* ``top_random_4`` and ``top_random_32`` failed in Verilator: a record took
  bank 0 where the reference model allowed only bank 1, during a swap. The
  cause was the reference model, not the design or a testbench race. Rerun
  in Verilator with the former model and a trace of its swap state, the
  record of ``top_random_4`` (cycle 62752, round 48627, ``R_swap`` 48637) was
  LATE and took its bank in cycle 62755, the latest cycle in which the
  window base can have reached ``R_swap``. The former model took the swap as
  complete from that cycle, although by the former rule the record still
  took, and then read, the old bank. The
  seed sweep found the same error in the simulator (the 600-round random test
  with seed 11, now ``top_random_11``). The record fills no frame, so no round
  mixed parameter sets. The model now follows the specification's swap-late
  rule and completes the swap by ``X + 1``, and ``top_random_11`` passes.
  ``top_random_4`` and ``top_random_32`` pass in Verilator with the present
  model, in a build of the testbench before the per-round bank check.
  Every record that joins a round is also held to one bank per round by the
  testbench, in both simulators.
* ``top_random_init`` failed in Verilator on a RAM wrapper's address check in
  the first cycle of reset, where the requester still showed its random start
  state. The wrapper checks now apply out of reset only. The coverage run has
  not been repeated since.

Mutants
-------

* m008 left the table because its line is gone (the likelihood no longer
  builds its square in that function), and m031 was drawn for the lane in its
  place, so 30 rows are active.
* m019 and m025 (reset values of two assembler registers that are reloaded
  before use) are the two waivers, each with its reason in the table.
* m028 changes the reset value of the channel map's read register. No test
  can see it, and eqy cannot prove it because its partitions drop the reset
  state and the register file's state machine, so it is proved equivalent by
  k-induction in SymbiYosys (``make mutants-equiv``) instead of eqy or mcy.
* Ten rows were drawn for the feedline front end (m032 to m041) and four for
  the statistics (m042 to m045). m038 (the kernel filter's result bank loaded
  in the wrong cycle) survived its test. It is equivalent for every legal
  setting, because every window has at least four boxcars of one bank, and it
  is proved so by k-induction in SymbiYosys under those input rules, with the
  tap store and the tone accumulators as black boxes (``m038.sby``).
* Thirteen rows were drawn for the ADC build (m046 to m057: the trigger path,
  the record joins and parameter flops, the ADC registers, and the ADC modes
  of the tagger and the assembler). m053 (the firmware read default, which
  only a read of state 3 can reach) survived its test. The register file never
  sends state 3, so it is proved equivalent under that rule by k-induction in
  SymbiYosys (``m053.sby``). Its line sits in the read stage that both
  parameter stores share, so the proof takes that stage alone, with the
  store's words as free inputs, and covers both builds. Its firmware read data
  is compared only once a read has loaded it, as the register has no reset.
* m042 and m043 name lines of the statistics store, to which the clear walk
  moved from the moments.
* m037 left the table because its line is gone (the oscillator's phase steps
  are now split adds), and m058 was drawn for the oscillator in its place.

Weaknesses
----------

* Between synthesis runs with no change to the paths concerned, the
  ideal-clock figure has been seen to move by more than 100 ps, because
  synthesis sizes cells against its layout estimate only and builds adders
  for area where that estimate shows room. The feedback latency of the IQ
  build is 24 cycles, the limit, so no stage can be added on the feedback
  path.
* The tagger's timer assertion allows expiry up to ``TIMEOUT + 25`` cycles,
  one more than the specification's interval.
* The tagger checks only the oldest open round against its timer each cycle,
  so rounds opened together close on consecutive cycles. This stays inside
  the specified interval of ``TIMEOUT`` to ``TIMEOUT + 24`` cycles.
* Inside that interval the reference model follows the design's outcome, so a
  fault that closes a round early but still inside the interval would not be
  seen.
* ``top_random_6`` failed because the reference model took the cycle of a
  force-close as the closing cycle of every round it closed. A round whose
  timer had already expired closed earlier, and its frame left one or two
  cycles before the model allowed. The design and the specification's
  handover figures were right. The model now takes a force-close as an upper
  bound only, and the test passes.
* The reference model bounds ``X``, the first cycle after a swap request's
  effect with the round condition, by the write's acceptance and response and
  by the handover interval of the last round below ``R_swap``. A record that
  takes its bank inside those bounds may be classified on the old bank,
  swap-late or classified on the new bank, as the bounds allow, so an error of
  a cycle or two in the start of the swap-late interval is not seen. Records
  accepted up to the write response may take the old bank whatever their
  round, and those accepted in the three cycles before the write the bank of
  either rule, because the bank is taken three cycles after acceptance and
  the model knows the request's effect only to within its write handshakes.
* A classified record whose channel's parameters were never written gives an
  unknown LLR in simulation. Firmware must load the bank before enabling.
* The specification leaves open when the emitter takes the oldest waiting
  round: once the output has room for the frame's first beat, or for the
  whole frame. The model's DEPTH check allows any cycle from the first to 4
  cycles (``EMIT_LATENCY``) after the second, and after the emitter is free,
  so a missed drop is seen only as far as frames are short;
  ``bursty_depth`` has a run with one-beat frames for it. The check also reads
  the 128-beat output as the whole buffer between the emitter and the port,
  so an emitter that took a round into stages of its own beyond the output
  would fail it although the specification does not forbid that. Within
  these allowances a change of one cycle in the waiting delay (21 cycles after
  the handover) is not seen by any test.
* The queue-full rule of the round buffer (31 entries of waiting rounds and
  skipped ranges) is allowed, not required: the model accepts a drop wherever
  the skipped ranges in the queue and ``DEPTH + 1`` rounds could fill 31
  entries, and does not see a missed queue-full drop.
* The boundary of a queue-full drop (a record that reaches the assembler one
  or two cycles before its round is dropped) cannot arise in the IQ build,
  where a queue-full drop takes only the oldest waiting round, and a round
  waits only once every record the tagger counted for it has reached its
  slot. No IQ test drives a queue-full drop to its exact cycle, so the IQ
  build's share of that rule rests on the model's allowance above.
* The reference model keeps the round condition of a pending swap once it
  holds, as the specification now requires, but it lets only LATE and
  UNMAPPED records be swap-late. A swap-late record that is OUT_OF_RANGE,
  possible after a resynchronisation of 2^15 rounds or more in the cycle or
  two before the swap completes, would be refused by the model and the
  testbench. No test makes one.
* ``make sweep`` has run the IQ build's three random settings over 40 seeds
  each in the simulator only (120 runs, one failure, now ``top_random_11``).
  Its Verilator half and the ADC build's settings have not been run, so the
  random tests' streams in Verilator are covered only by the test list's own
  seeds in ``make coverage``.
* The testbench checks only that the timestamp offset from acceptance is
  constant, because the specification does not fix it.
* Counter reads are held to the exact counter timing, but where no port
  shows an event's cycle (the handover of a round its timer closed, the entry
  of a frame or gap frame into the output, a drop, the completion of a swap
  that waited) the model allows every cycle the specification leaves, so such
  a count may read one of several values near a clear or a read. The delays of
  ``CNT_REFUSED`` and ``CNT_SWAPS`` are not met at their edge, because the
  testbench makes one register access at a time.
* The feedline tests exercise only the low 22 bits or so of the 64-bit
  timestamp, so a narrow sample counter would pass them.
* The feedline's random tests often pick large output shifts, which hide
  low-order errors. Exact low bits rest on the small-amplitude phases and the
  ``nco_phase``, ``fresh`` and ``limits`` tests.
* The spur check runs on ten FREQ values through the design (76 through the
  model) and is too slow for the coverage run in Verilator.
* The kernel filter's firmware write relies on the tap SRAM holding its read
  data for a cycle, which holds because the datapath never reads a bank that
  firmware reaches.
* A firmware access to a kernel bank in use is caught only by an assertion in
  the feedline. No test drives it, because a test cannot expect a failure.
* The integrator's window control still comes from one register of the mixer
  and fans out to every tone's sums, so the integrator stays near the limit
  in synthesis. Attributes that keep duplicated registers apart do not stop
  synthesis from sharing the logic behind them.
* The carry into the upper half of the ingress's high word count is tested
  only by forcing the counter in the ingress unit testbench, because a natural
  wrap takes 2^39 cycles. That testbench runs in the simulator only, as
  Verilator refuses its force and release.
* The mixer bank is about half of the feedline's area. Each tone now holds
  four extra sine-table copies for the restart phases, its products in four
  parts, and its own sample registers.
* Near the end of a statistics clear the model accepts either outcome, within
  16 cycles, for a clear request, a ``MOMENT_SELECT`` write, a bin read, the
  clearing bits of ``STATS_STATUS``, capture reads and ``CAPTURE_STATUS``.
  Records that arrive while the clears started by reset end are settled from
  the totals the block reports, checked only for oldest-first order.
* Saturation of ``COUNT``, ``SUM_I``, ``SUM_Q`` and of a histogram bin cannot
  be reached in simulation time and is not tested. ``SUM_II``, ``SUM_QQ`` and
  ``SUM_IQ`` saturate in ``stats_saturation``.
* The statistics clear's RAM walk runs two cycles past the window that
  ``STATS_STATUS`` shows, in the moments and in the histogram. Firmware reads
  wait for it, so it is not visible at the ports.
* Synthesis of the statistics as a top of their own (``make synth
  TOP=zq_cal_stats SYN_DIR=build/synth_stats``) meets 600 MHz by its layout
  estimate (+9 ps) but not with an ideal clock (-37.4 ps, on the high half of
  the moments' saturating add, where the limit check selects every bit of a
  field). The same high-half logic had +2.5 ps in an earlier run of this top
  and +48.5 ps in the IQ build's latest run. A further stage in that add would
  lengthen the loop that forwards a record's result to the next record of the
  same entry.
* The histogram and the moments each keep two assertions on their own record
  take and freeze inputs (no record taken during a clear, firmware reads only
  while frozen), which read alike.
* ``CNT_STAT_OVERFLOW`` and ``CNT_STAT_SKIPPED`` are read by the testbench
  only at quiet points, so their delay bound of 16 cycles is not checked.
* The statistics add about 24,800 um2, mostly 62 register-file macros.
  Packing two bins per 64-bit word would halve the histogram's macros.

ADC build
~~~~~~~~~

* The specification now pairs out-of-range lead entries per feedline, so
  feedlines that resume after an outage at different rounds resynchronise
  within two triggers. The design still pairs any two consecutive
  OUT_OF_RANGE entries, so interleaved entries of different rounds never pair
  and a single far trigger of two mapped tones resynchronises. ``adc_resync``
  checks the recovery cases and fails until the design follows the rule.
* Under the per-feedline pairs, feedlines that resume 32 or more rounds
  beyond the window that the first pair sets stay out of range for as long
  as the other feedlines send rounds in range, because every mapped entry
  that is not OUT_OF_RANGE clears every feedline's pending entry. The
  specification states the case of rounds behind the window base (LATE) but
  not this one. ``adc_resync`` accepts it in its phase a hundred rounds apart.
* No test sends an entry that meets its round inside the timer interval
  (``TIMEOUT`` to ``TIMEOUT + 24`` cycles after opening), because the model
  takes the earliest expiry. That part of the tagger is tested in the IQ
  build only.
* Where the specification leaves a choice the ADC tests check invariants:
  the cycle of a DEPTH drop only through round order and once-only, the
  capture as a set within 160 records of the feedback order (the merge order
  is free), swap completion within 32 cycles of the rule allowing it (the
  model's bound, not the specification's), and ``CNT_DISCARDED`` and
  ``CNT_REFUSED`` as ranges near a queue-full drop and raw accesses.
* In the random ADC tests only about one classified record in eight has an
  LLR short of saturation, so the double-precision check covers little of
  the LLR range there. The generator's trace noise is white and every tone's
  noise reaches every other tone's point through the mixer, so by our
  estimate each point carries the noise of all eight tones and lies farther
  from its state's mean than the mixture says. ``make accuracy-adc`` fits
  the LLR scale of most channels, and still only 34% to 43% of its LLRs are
  under 15 nat (the others lie at 15 nat or beyond, where the limit does
  not apply). The swap and restart tests use
  kernels of at most 24 taps.
* ``trig_ready_o`` is checked in every cycle against the expander's room
  rule, except that a ready held low with room is not flagged while a
  ``CTRL`` or ``SWAP`` write is outstanding, because the testbench does not
  see the cycle in which such a write takes effect.
* The specification now fixes the queue-full boundary by the cycle in which
  a record leaves the merge, which the ports do not show and the
  specification does not fix (the merge FIFOs' latency is not given). The
  top-level model therefore still holds ``CNT_DISCARDED`` to a range near a
  queue-full drop, and no top-level test aims at the boundary cycle. Only the
  assembler's own testbench checks it.
* The model completes a swap in the first cycle the rule allows, from its
  own account of the old-bank windows and records in flight, because the
  swap-late triggers depend on that cycle. Where a round below ``R_swap`` was
  closed by its timer, the design may reach the round condition up to 24
  cycles after the model (the model takes the earliest expiry). The model
  then allows ``STATUS`` that much later but still judges swap-late triggers
  by its own window base, so a trigger accepted in those cycles could be
  judged wrongly. No test places one there.
* The statistics model takes a record as labelled by its status, so it counts
  swap-late records (LATE, not classified) in the moments. ``adc_swap_late``
  compares the moments and fails on that until the statistics model takes the
  erasure flag into account, and so would ``adc_model_random_N`` on a run
  whose resent rounds meet a swap's last cycles.
* The one-bank check of every test groups records by reset and by the
  generation in which the model tagged them, which the ports do not show.
* A kernel access through ``KERNEL_DATA`` waits for the front end's answer
  with no timeout, so a lost answer would hang the register interface. Only a
  simulation assertion bounds it. The register file also reads the ADC range
  verdict three cycles after the address, by its fixed state sequence, with
  no assertion on that timing.
* The expander keeps room in both of a feedline's queues for a trigger whose
  class is not known yet, and does not count the grants of the same cycle,
  so a trigger can be held off with only one trigger queued.
* The highest round that ``R_swap`` is taken from lags the triggers by one
  cycle. This is correct only because every trigger ready is low in the cycle
  a swap request takes effect. The tagger's resynchronisation output leaves
  its decide stage without a register.
* The ADC lanes hold about 89,000 registers, 24,576 of them parameter flops,
  and the merge FIFOs take 20 register-file macros. The ADC assembler is about
  twice the IQ one, with a few picoseconds of margin. The expander holds
  about 3,900 flops, mostly the timestamps in its OVERRUN queues. The lanes'
  busy flag is conservative.
* A firmware write to the parameter flops in the cycle the datapath reads
  the same bank is dropped, as in the IQ build's banks. It cannot happen while
  the register file refuses parameter accesses during a swap, and it is
  asserted against.
* The mutant rows m033 to m035 and m039 name lines that have moved. The run
  finds them by their text, which is unique.
* Both builds' testbenches use one frame sink, whose ready patterns are
  declared in ``dv/tb/tb_sink_pkg.sv``. The ADC testbench package still
  declares its own copy of that enum, in the same order, and the sink takes
  the pattern as a number so that both enums can be passed. The register
  file and assembler testbenches of the two builds share their AXI4-Lite
  manager and their DUT harness, and keep their own register models,
  stimulus and monitors.
