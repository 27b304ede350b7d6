Known issues
============

This list holds every failing test, missed target and feature not yet built,
and the weaknesses we know of, each with its reason. Work lands with these
open; a release closes them.

Features not built
------------------

* ``make coverage`` has run over the whole test list. Lines and branches
  are above 90% in both builds and in the whole of ``rtl/``, but 12 of the
  test plan's cover points are not reached (see the coverage items below),
  so the run fails.
* ``make equiv`` of the whole block has not been run, and CI does not run
  ``make pnr``.
* ``make pnr`` takes the IQ build whole with 32 channels in place of 256, and
  one feedline whole with only its first tone brought out (the wrapper tops
  in ``syn/``). The other seven tones of the feedline get zero settings and
  open results, so synthesis removes their mixers, sums and kernel products.
  The per-tone window control copies and the kernel tap SRAMs stay whole.
* The ADC top and its lane group (``zq_adc_lanes``) are in no layout. At full
  size they are far over 40,000 cells, and the tone and feedline counts are
  package constants, not fields of the configuration struct, so no reduced
  ADC build can be set from a wrapper. The trigger select and expander, the
  record join, the parameter flops, the lane merge and the register file's
  ADC part are laid out as units of their own, so the wires between them,
  the lanes and the feedlines are timed only by the port delays.
* The routed netlist of the reduced feedline was not proved equal to its
  RTL. The equivalence check ran out of its 1,800 s budget with all 72,092
  compare points undecided (exit 2). Synthesis keeps the registers marked
  to be kept in all eight tones (17,460 registers), and the layout flow
  removed those without a load (5,079 registers after routing), which may
  hinder the register matching. This was not investigated further.
* The equivalence check of the reduced IQ build's routed netlist (219,014
  cells) had not ended after about 15 minutes and was stopped, so that
  layout is not proved equal to its RTL either.
* ``make gate-iq`` passes on the IQ build's synthesized netlist of the final
  RTL: ``top_smoke`` runs on it with the cell models, and its reset from
  unknown values leaves every AXI4-Lite ready and valid, the point stream's
  ready, the detector stream's valid and the feedback valid known within the
  64 cycles checked. ``make gate-adc`` has not been run, and neither has
  ``make equiv`` of either build.
* CI runs lint, elab, the tests, the mutants, the mutant proofs, ``make
  formal`` and ``make coverage-ci``, which fails until the cover points below
  are reached. ``.ci/run`` has not been run as a whole with the coverage step.
* The proofs of ``make formal`` (listed in the verification notes, Formal proofs) are
  partial. In ``make formal`` the round queue and frame emitter are proved
  only to bounded depths (27 cycles for round order and drops, 43 for the
  frame checks and the output FIFO), because the solvers slow down steeply
  once rounds leave the queue. The frame properties are also proved
  unbounded, but that proof takes about five minutes and is not in CI. Round
  order and drops are not proved unbounded (abc pdr proved none of them in
  seven minutes). Rounds take 21 cycles to reach the head, so the order proof sees
  only the first few rounds leave. The round buffer itself (slot ownership,
  arrival masks, the ADC build's slot counts and discards) is not in any
  proof. Its 128 slots of 64 words are fixed by the slot field width, so the
  configuration cannot size it down, and a proof at full size was not tried.
  Its head flag and read data are free inputs of the queue proofs. The bound within which a waiting round
  leaves is not proved. A harness check of it from the handover failed at a
  40-cycle bound, because a burst of skips ahead of a round merges one token
  a cycle into the pending gap, and a bound that covers that needs a depth
  the bounded proof cannot reach. Simulation checks it with ``a_progress``.
* The swap proofs take the epoch controller with a model of the bank users
  that calls the same package functions as the tagger and the trigger
  selection. The tagger, the trigger selection, the lanes and the feedlines'
  bank-busy flags are not in the proof. The ADC build's window of up to 1,240
  cycles is scaled down to 6 cycles. The rule that a record of a pending
  swap reads the old bank below ``R_swap`` and the new one at or above it has
  no concurrent assertion in the RTL of either build yet. The other swap
  properties have theirs (see the verification notes, Formal proofs).
  Of the queue proofs, the drop rule and the wait of an offered job have no
  concurrent assertion either.

Missed targets
--------------

No synthesis target is missed at present. With the per-tone window control,
the written-out partial products and their operand copies, the moments'
select copies, and synthesis aiming at 92% of the period, the three runs on
the merged RTL meet 600 MHz by both figures:

=====================  ===================  ===============  ===========
run                    ideal clock          layout estimate  area (um2)
=====================  ===================  ===============  ===========
``make synth``         +38.8 ps             +146 ps          74,008.4
``make synth-adc``     +42.8 ps             +144 ps          263,639.5
``make synth-fe``      +45.5 ps             +136 ps          39,072.9
=====================  ===================  ===============  ===========

The ADC run was made on the merged RTL just before the moments' select
copies. Before those copies the IQ build missed by 7.4 ps and, in another
run, by 16.2 ps with an ideal clock on the moments' add and product stages,
so the statistics are the block's tightest paths by that figure. The margins
are smaller than the run-to-run spread of the ideal-clock figure.

Failing tests
-------------

* ``top_swap_late_flood`` failed on the testbench and the reference model, not
  on the design. The reference model completed a swap requested with no round
  opened in the cycle of its effect even when LATE records took the old bank
  in that cycle, where the specification completes it by ``X + 1`` and makes
  the records in between swap-late. The test also required UNMAPPED records
  after the swap from streams that contain none. It passes now.

* ``top_random_6`` failed because the reference model, on taking a swap as
  complete from a LATE record on the new bank (accepted in cycle 46350),
  judged that record against the bank it had just made active and so required
  it to be swap-late. The design had completed the swap in cycle 46329, the
  first cycle of the round condition, and classified the record on the new
  bank as the specification requires, so the model now makes that judgement
  against the bank that was active before, and the test passes.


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
  model and testbench, the per-round bank check included, in the full
  ``make coverage`` run, and are no longer listed as failing there. Every
  record that joins a round is also held to one bank per round by the
  testbench, in both simulators.
* ``top_random_init`` failed in Verilator on a RAM wrapper's address check in
  the first cycle of reset, where the requester still showed its random start
  state. The wrapper checks now apply out of reset only, and every IQ
  top-level test passes in Verilator in the full ``make coverage`` run.
* The unit test ``lane`` fails in Verilator at cycle 30474: a firmware read
  returns a stored word where the testbench's mirror expects 0. It passes in
  the simulator, whose random stream for the same seed differs. Not yet
  diagnosed.
* The unit tests ``regfile_adc`` and ``regfile_adc_2`` fail in Verilator: a
  read of ``CHANNEL_MAP[31]`` returns the 0x00001234 just written where the
  testbench's model expects 0. Both pass in the simulator. Not yet diagnosed.
* ``adc_model_random_6`` (the ADC model test with 10% overrun triggers and
  four swaps, seed 6) fails in Verilator: feedback port 3 gives an UNMAPPED
  record for channel 29, round 33024, shot 2749 in cycle 31873, where the
  reference model expects no record, and no record of the model goes
  missing. It passes in the simulator, whose random stream differs. Whether
  the design or the model is wrong has not been found yet.
* These four are listed in ``dv/tests/known_failing_verilator.list``.

Coverage
~~~~~~~~

* ``make coverage`` over the whole list gives 99.2% of lines and 98.4% of
  branches in the IQ build, 99.4% and 98.8% in the ADC build, and 99.4% and
  98.8% in the whole of ``rtl/``. Of the cover points, 39 of 40 in the IQ
  build and 64 of 75 in the ADC build are reached. No IQ test makes a
  queue-full drop. No ADC test sets a kernel of 256 taps, makes a DEPTH drop
  with ``DEPTH`` 16 or a swap request while the tagger holds a round, or
  makes the register accesses of eight SLVERR causes (``TIMEOUT`` of 0,
  ``MOMENT_SELECT`` value, clear while that clear runs, histogram setting
  and ``MOMENT_SELECT`` while not frozen, histogram read while not frozen,
  capture read while running, channel-map collision). The IQ build reaches
  those eight in the shared register file. Each needs a test, so ``make
  coverage`` and ``make coverage-ci`` fail on their cover points.
* The Verilator step of the top-level benches (643 and 800 CPU s) goes to the
  test sequence, which Verilator inlines with every task of the testbench
  module into one coroutine of 25 to 28 MB of C++. Putting the sequence's
  tasks out of line (Verilator's ``no_inline_task``) should shorten both the step
  and the compile, but Verilator refuses it in a configuration file and warns
  (``IMPURE``) for tasks that read module variables, so it was not done.
* ``make coverage-ci`` costs about 6,400 CPU s from a clean tree (5,700 of
  builds and 680 of runs, measured in parts on 8 shared cores). With the
  rest of CI at a few thousand CPU s, ``.ci/run`` is close to its 10,000 CPU
  s budget, and its total was not measured. ``-O1`` was chosen over ``-O0``
  from the IQ bench alone (two tests); ``-O2`` was not measured.
* The likelihood-tie point reads the LLR unit's clamp register five cycles
  after the unit's input. If the stages of ``zq_llr`` change, the bind must
  follow.
* A refusal that none of the listed SLVERR causes explains is not reported.
* The cover points are compiled into the Verilator models only. The
  simulator does not see them.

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
* m041 left the table because its line is gone (the kernel tone now sums the
  part products of each Re and Im piece in stage 2), so 55 of the 58 rows are
  active and the kernel has three. No row has been drawn in its place yet.

Weaknesses
----------

* Between synthesis runs with no change to the paths concerned, the
  ideal-clock figure has been seen to move by more than 100 ps, because
  synthesis sizes cells against its layout estimate only and builds adders
  for area where that estimate shows room. Synthesis now aims at 92% of the
  period by that estimate (see ``tools/README.rst``), which keeps a margin
  but does not remove the cause. The feedback latency of the IQ build is 24
  cycles, the limit, so no stage can be added on the feedback path.
* The tagger checks only the oldest open round against its timer each cycle,
  so rounds opened together close on consecutive cycles. This stays inside
  the specified interval of ``TIMEOUT`` to ``TIMEOUT + 24`` cycles.
* Inside that interval the reference model follows the design's outcome, so a
  fault that closes a round early but still inside the interval would not be
  seen.
* Swap-late records (records of rounds below ``R_swap`` while a swap drains)
  carry no hard decision for active reset: their erasure flag is set and
  their hard decision is 0. This lasts at most two cycles in the IQ build and
  up to 1,240 cycles in the ADC build, where a swap-late trigger also opens
  no window. The specification tells the feedback consumer to treat such a
  record as a missing measurement.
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
  Its Verilator half (``make sweep SWEEP_SIMULATORS=verilator``) has run
  all eight random settings of both builds over seeds 5 to 11 only, not 1 to
  40, for lack of time (56 runs, one failure, now ``adc_model_random_6``).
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
  model). In the coverage run in Verilator it took 949 s on a loaded machine,
  the longest unit test there.
* The kernel filter's firmware write relies on the tap SRAM holding its read
  data for a cycle, which holds because the datapath never reads a bank that
  firmware reaches.
* A firmware access to a kernel bank in use is caught only by an assertion in
  the feedline. No test drives it, because a test cannot expect a failure.
* The ADC build's margin with an ideal clock is small (see Missed targets).
  Its worst path is in stage 2 of a kernel tone, where each bit of a tap copy
  selects rows of three pieces. A copy of each tap part for every box part
  would lower that load, at 128 more flops per tone.
* The integrator decodes the window control a cycle ahead and takes it from
  32 registered copies (one for each half of every tone's I and Q sums). Like
  the other register copies in the mixer, the oscillator, the kernel tone and
  the likelihood, they stay apart only by the keep attribute. A synthesis run
  that joined them would bring the fan-out back.
* The carry into the upper half of the ingress's high word count is tested
  only by forcing the counter in the ingress unit testbench, because a natural
  wrap takes 2^39 cycles. That testbench runs in the simulator only, as
  Verilator refuses its force and release.
* The mixer bank is about half of the feedline's area. Each tone holds four
  extra sine-table copies for the restart phases, its products in four parts,
  and a copy of its sample part for every part of every product.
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
* The duplicate scan of the whole tree still finds code written twice in
  places we left alone: the IQ and ADC register testbenches share long runs
  of register checks beyond their common AXI4-Lite manager, the cover-point
  files of the two builds (``dv/tb/tb_cover.sv`` and
  ``dv/tb_adc/tb_adc_cover.sv``) repeat their record-status and frame
  points, the two gate-level reset harnesses (``dv/gate``) repeat their
  output checks, and the two RAM wrappers repeat their macro tiling. The two
  tops share only their reset synchronizer and core hook-up, which each build
  needs.
* The written-out row product (one shifted row for each bit of a signed
  part, the top row subtracted) stands five times with different widths: in
  the likelihood (twice), the kernel tone, the oscillator and the mixer. One
  package function over the widest parts would serve all of them, but every
  copy sits on a path that meets the clock by a few tens of picoseconds, so
  the change waits for a round of synthesis runs to confirm it.
* ``CNT_STAT_OVERFLOW`` and ``CNT_STAT_SKIPPED`` are read by the testbench
  only at quiet points, so their delay bound of 16 cycles is not checked.
* The statistics add about 24,800 um2, mostly 62 register-file macros.
  Packing two bins per 64-bit word would halve the histogram's macros.

ADC build
~~~~~~~~~

* A feedline whose rounds lie 32 or more past the window after a
  resynchronisation, or behind it, stays OUT_OF_RANGE (or LATE) for as long
  as the other feedlines send in range, which is the specification's limit.
  Its checks then become timeout erasures in every frame, and only
  ``CNT_OUT_OF_RANGE``, ``CNT_TIMEOUT`` or ``CNT_LATE`` show it. A status bit
  per feedline, set after a number of consecutive far or LATE lead entries of
  that feedline, would let firmware see it and restart.
* A resynchronisation pairs two triggers of one feedline, not two entries, so
  that one stray far trigger cannot move the window. After an outage the
  rounds of the first two triggers of the feedline that pairs first are both
  lost, one round more than pairing entries would lose.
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
* Both builds' testbenches use one frame sink, whose ready patterns are
  declared in ``dv/tb/tb_sink_pkg.sv``. The ADC testbench package still
  declares its own copy of that enum, in the same order, and the sink takes
  the pattern as a number so that both enums can be passed. The register
  file and assembler testbenches of the two builds share their AXI4-Lite
  manager and their DUT harness, and keep their own register models,
  stimulus and monitors.
