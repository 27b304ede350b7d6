Known issues
============

This list holds every failing test, missed target and feature not yet built,
and the weaknesses we know of, each with its reason. Work lands with these
open; a release closes them.

Features not built
------------------

None. Every feature of the requirements is built and tested at the top
level of its build.

No data loss or hang is known to be open. The last one, records lost in a
lane's merge FIFO of the ADC build under a flood of OVERRUN records, is fixed
(see `Failures found and fixed`_). Every test passes in the simulator. In
Verilator every test passed in the full ``make coverage`` run on the RTL
before the merge and kernel repairs, which held 138 tests, and the tests
added since pass there too where they were run (see `Coverage`_).

Sign-off
--------

* CI does not run ``make pnr``, ``make equiv``, ``make gate``, ``make
  sweep``, ``make formal-long``, ``make coverage`` or ``make accuracy-adc``.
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
* A routed netlist is proved against its RTL in two steps (``make
  pnr-unit``): the synthesized netlist against the RTL, guided by the
  intermediate netlists that synthesis writes, and then the routed netlist
  against the synthesized one. A single check from the RTL straight to the
  routed netlist left all 72,092 compare points of the reduced feedline
  undecided, because the flow's dead-logic removal and repair take the
  netlist away from what the guidance describes.
* The reset synchronizer's cell (``zq_sync_cell``) is proved as a unit of its
  own. With the cell inside a top, the checker could not pair the cell's
  output register with a register of the reference, which it needs to rule
  out pulses on the resets, and the reduced IQ build and the ADC top ended
  with no answer (exit 2) in every earlier run. The cell is now a black box
  in both the netlist and the reference of each part that holds it, so its
  output is a free input there, and the checker's pulse guard stays on. In
  ``make equiv`` the cell is a unit of both lists and is synthesized alone.
  In ``make pnr-unit`` synthesis keeps the cell whole in the reduced IQ
  build, and the module kept in that netlist is the one proved against its
  RTL, so the chain from the RTL to the routed netlist is closed. What the
  split leaves out is any fault that needs the cell and the registers it
  resets together: the top's check takes any waveform on the synchronized
  reset, and the cell's check compares its output alone. The cell is
  proved at its default ``ResetValue`` of 0, the only value the design
  uses.
* The layout runs below were made with ``NPROC=2
  NUM_CORES=2`` (the lane and the assembler with one core each), by ``make
  pnr-unit PNR_UNIT=UNIT``. Every unit routed every net with no router
  violation, met setup and hold at both corners, and was proved equal to its
  RTL in both steps (exit 0). The reduced IQ build, the reduced feedline, the
  trigger expander, the record join and the lane merge ran on the release
  RTL, after the OVERRUN hold of the merge and the kernel tap store's reset
  at clock edges, on a machine of 8 cores that other jobs shared, so their
  flow times are loaded figures. The trigger select, the parameter flops,
  the ADC register file, the lane and the assembler hold none of the modules
  that those changes touched, and their runs were made before them. Slacks
  are in ps and check times in seconds.

  ============================  ========  ======  ======  ======  =====  =====  =====  =====  =====
  unit                          routed    macros  setup   setup   hold   hold   check  check  flow
                                cells             WC      BC      WC     BC     1 (s)  2 (s)  (min)
  ============================  ========  ======  ======  ======  =====  =====  =====  =====  =====
  ``zq_iq_top_reduced``         226,663   111     +263.1  +756.1  +42.0  +15.5  246    11     8.3
  ``zq_adc_feedline_reduced``   40,549    2       +311.9  +624.6  +54.0  +19.8  144    3      1.7
  ``zq_trig_select``            1,718     0       +139.9  +415.5  +61.9  +44.6  8      2      1.4
  ``zq_trig_expander``          16,957    0       +190.6  +438.8  +30.7  +32.4  6      2      1.0
  ``zq_record_join``            18,073    0       +551.4  +611.5  +34.2  +33.7  9      1      1.3
  ``zq_param_flops``            30,692    0       +714.5  +965.8  +37.2  +35.0  39     12     4.4
  ``zq_lane_merge``             24,944    20      +416.4  +592.8  +45.1  +27.8  4      1      1.2
  ``zq_regfile_adc``            14,703    0       +239.9  +464.7  +50.7  +29.7  8      3      1.9
  ``zq_lane``                   44,976    0       +179.0  +540.2  +43.8  +18.2  103    8      4.6
  ``zq_detector_assembler``     45,010    70      +286.3  +502.3  +48.0  +13.2  28     6      10.4
  ============================  ========  ======  ======  ======  =====  =====  =====  =====  =====

  The synthesized netlists of the reduced IQ build and the reduced feedline
  have 203,012 and 101,836 cells, and the IQ build's synchronizer cell took
  under a second against its RTL. The reduced feedline's sign-off report
  traced every input pin of its two kernel SRAM macros to 1,142 driving
  flops, none with an asynchronous clear or preset; the same check failed
  the netlist of the RTL before the repair, with 5 cleared drivers a macro. Before repair after clock-tree synthesis, the reduced IQ build's
  worst path was -122.9 ps, at the round buffer's write enables, and repair
  brought it to +232 ps. The first step of the reduced IQ build, the reduced
  feedline and the assembler lets an unknown value of the RTL take any
  value, because the reference holds unknown values, which were not traced
  to their lines.
* ``make equiv-iq NPROC=2`` proved the IQ build (``zq_iq_top``, 165,738
  cells, 143 boxes with the synchronizer cell) in 93 s after 41 s of
  synthesis, and the synchronizer cell in 1 s, both exit 0, on the release
  RTL. The top's check
  also takes unknown values of the RTL as any value.
* ``make equiv-adc NPROC=2`` proved every unit of the ADC build's list as one
  target in 7.7 minutes (exit 0 for each), on the release RTL. The netlists proved are those of
  the units, not the flat netlist of ``make synth-adc``, and each unit's
  check takes the others as boxes compared at their pins only. The ADC top's
  part and the feedline take unknown values of the RTL as any value.

  ======================  =======  ===============  ===========
  unit                    cells    synthesis (s)    check (s)
  ======================  =======  ===============  ===========
  ``zq_adc_top``          107,312  21               52
  ``zq_adc_feedline``     254,282  59               236
  ``zq_trig_select``      1,444    1                5
  ``zq_trig_expander``    14,917   3                8
  ``zq_record_join``      15,723   3                11
  ``zq_param_flops``      26,978   4                11
  ``zq_lane``             40,723   6                33
  ``zq_lane_merge``       9,914    2                4
  ``zq_sync_cell``        5        0                1
  ======================  =======  ===============  ===========

* The netlists that the equivalence targets synthesize are not the sign-off
  netlists, and two of them miss the clock with an ideal clock on the
  tagger. In ``make equiv-iq`` the path from the window base (``base_q``) to
  the handover's close mask misses by 195.0 ps (184 endpoints, all
  ``close_mask_q`` bits), where ``make synth`` builds that register with a
  synchronous clear and the endpoint has +335 ps. Synthesized the same way
  from the RTL before the owner rule, which does not touch the tagger, the
  IQ top had +52.8 ps. In the ADC top's part of ``make equiv-adc`` the path
  from the window base to the tagger's read stage register ``read_q`` misses by
  15.8 ps, where ``make synth-adc`` gives that endpoint +226 ps. Both meet
  by the layout estimate (+171 ps and +138 ps). The close mask is a select
  of 256 bits from the held rounds' masks by the low bits of the window
  base, so its margin depends on how synthesis spreads that select's
  fan-out.
* ``make gate-iq`` passes on the netlist of ``make synth NPROC=2`` of the
  release RTL (165,772 cells, +23.9 ps with an ideal clock): ``top_smoke`` runs on it with the
  cell models (328 records, 40 frames, 113,271 cycles, no error), and the
  shared reset harness leaves all 8 control outputs known within the 64
  cycles checked after a reset from unknown values.
* ``make gate-adc`` passes on the netlist of ``make synth-adc NPROC=2`` of
  the release RTL (1,454,830 cells): ``adc_smoke`` runs on it with the cell
  models (512 records, 20 frames, 10,753 cycles, no error), and the shared
  reset harness leaves all 14 control outputs known within the 64 cycles
  checked after a reset from unknown values. The run took 1.5 minutes. The
  gate-level file lists define ``ZQ_NETLIST``, which takes out the
  testbench's two reads of the core's next round to emit (used only by the
  wide resynchronisation tests), because the flattened netlist does not keep
  that name. ``make synth-adc`` took 8.3 GB and was killed for memory once
  while the layouts and equivalence checks ran beside it.
  Both gate-level targets run with the cell models' timing paths off, so
  they check function and reset, not timing.
* CI runs lint, elab, the tests, the mutants, the mutant proofs, ``make
  formal`` and, last, ``make coverage-ci``. The last clean-clone run of
  ``.ci/run`` with an empty HOME, on the present RTL with 86 coverage tests,
  passed every step and took 5,927 CPU s in 21 minutes on 8 cores with
  nothing else running. The run before it, on the release RTL with 84
  coverage tests, took 5,240 CPU s and failed ``make coverage-ci`` on two
  points, both mended since: ``feedline_random_init`` fired the reset cell's
  two-edge check from the random start state of the check's own history, and
  the ADC status cover point EXTRA was not reached, which ``adc_random_1`` in
  the CI list now reaches. The run described next is the one before the
  repairs. A clean-clone run of ``.ci/run``
  with an empty HOME, on the release tree with the per-bench levels of the
  coverage benches (see Coverage below) and 81 tests in ``make
  coverage-ci``, passed every step and reported 9,335 CPU s in 39 minutes
  on 8 cores that other jobs shared for part of the run. The margin to the
  budget of about 10,000 that a two-core CI machine allows is small, and the
  CPU time moves with the load: a run of the tree before the last testbench
  fix, beside a second CI run for most of its time, reported 10,175. The
  run before the levels changed, with 65 coverage tests, reported 10,118.
  The largest cost left to cut is the ADC top built twice (see Coverage
  below).
* The proofs of ``make formal`` (listed in the verification notes, Formal
  proofs) are partial. Round order and drops are proved unbounded by
  k-induction, but only at the proof's size (8 output beats, 2 checks,
  ``DEPTH`` up to 3, skips of up to 4 rounds). The checks that no job names a
  round not yet handed over are proved to 27 cycles only, because their
  induction needs the rounds in flight summed over the queue and did not
  finish within ten minutes. The frame properties and the head bound are
  proved to 43 cycles in ``make formal``, and unbounded only in ``make
  formal-long``, which is not in CI. Its tasks take about 30 minutes
  together by the times in the proof list (1,831 s), and the target has not
  been run as a whole since the round buffer's deeper tasks were added. In
  the queue proofs the head flag and the read data are free inputs.
* The round buffer's proofs are bounded in part, at 4 slots of 2 words. The
  slot properties of both builds (tasks ``slots`` and ``iq``) are proved
  unbounded by abc pdr. The ADC build's owner round of a written record and
  rule for writes into free slots (task ``writes``), its arrivals and its
  abandoned records are bounded to 12 cycles (13 in ``make formal-long``).
  The IQ build's rules that a kept record is written and that a waiting head
  round has all its records (task ``iq_kept``) are bounded to 7 cycles (8).
  Each further cycle takes the ADC proof about three times as long. On the harness before skips left the queue model, the
  abc pdr engine did not finish the two write rules within 14 minutes and
  proved none of the arrival properties within 7. On the present harness it
  gave no answer for the abandoned records within 10 minutes, and it proved
  the IQ build's other properties within 70 seconds but not those two within
  2.5 minutes. For the IQ
  build, k-induction with invariants on the queue model's order (rounds and
  skips ascending from the next round to emit), the buffer's record stage
  and newest handover, the masks and the records sent against the arrivals
  did not finish an induction step: yices was stopped after 10 minutes,
  bitwuzla after 7 and 10, and boolector after 2. With the order invariants
  alone, yices was stopped after 4 minutes and boolector after 2. Those
  invariants are therefore not in the harness. abc bmc3 grew as fast as
  smtbmc. The data words are not the cause, because the entry RAM feeds no
  property and is removed before the solver runs. Neither harness limits
  the rounds in flight, and the ADC build's rule that a record of its slot's
  owner is written is proved unbounded with the slot properties. Both
  proofs check the arrival masks through the read port only. The RTL's
  arrival checks are narrower than the proof. They cover owned slots only and
  compare the count of the head and the written slot, because the
  assembler's own testbench sends records outside the tagger's rules that
  may fill a free slot's position twice.
* The bound within which a waiting round behind others leaves, ``31 + DEPTH *
  (O + 12)`` cycles, is derived from the head bound, the one-cycle departure
  of skips and drops and the drop rule, and is not proved as one property.
  The head bound is proved with a model of the output stage that returns a
  credit in the cycle a beat leaves, where the design returns it one cycle
  later. Simulation checks the head bound with ``a_progress``.
* The swap proofs take the epoch controller with a model of the bank users
  that calls the same package functions as the tagger and the trigger
  selection. The tagger, the trigger selection, the lanes and the feedlines'
  bank-busy flags are not in the proof. The ADC build's window of up to 1,240
  cycles is scaled down to 6 cycles.

Missed targets
--------------

No coverage target is missed (see Coverage below).

No synthesis target is missed. The three runs meet 600 MHz by both figures.
With the per-tone window control, the written-out partial products and their
operand copies, the moments' select copies, a tap copy for every box part of
each kernel tone, and synthesis aiming at 92% of the period, the three runs
give:

=====================  ===================  ===============  ===========
run                    ideal clock          layout estimate  area (um2)
=====================  ===================  ===============  ===========
``make synth``         +23.9 ps             +135 ps          75,211.1
``make synth-adc``     +62.6 ps             +187 ps          264,942.4
``make synth-fe``      +43.4 ps             +138 ps          39,402.0
=====================  ===================  ===============  ===========

The IQ build's and the ADC build's figures are from the runs on the round
buffer with its owner rule, whose netlists ``make gate-iq`` and ``make
gate-adc`` take. The IQ build's worst path with an ideal clock is now in the
tagger, from ``last_resync_q`` to the window's ``closed_q``, and the round
buffer's worst endpoint has +118.5 ps. The ADC build's worst path is in a
lane's likelihood. The earlier runs gave +51.8 ps and +155 ps for the IQ
build in 73,975.0 um2, and +6.9 ps and +155 ps for the ADC build, on the
accumulator of one feedline's integrator, which the owner rule does not
touch.

On the RTL with the package's row product function but before the round
buffer's sizing and the new registers the IQ build had given +38.8 ps and
+146 ps in 74,008.4 um2 (``make synth``), the same as before that function.
The feedline's first run with the function (``make synth-fe``), where the
kernel tone cut each part product to the piece width before adding the two,
had +26.8 ps with an ideal clock against +45.5 ps before the change, so the
tone now adds at the function's width and cuts after the sum. The ADC build
(``make synth-adc``) had +42.8 ps on the merged RTL just before the moments'
select copies, and -2.4 ps on the same path in the first run with the
function. Before those copies the IQ build missed by
7.4 ps and, in another run, by 16.2 ps with an ideal clock on the moments'
add and product stages. The margins are smaller than the run-to-run spread
of the ideal-clock figure.

Before the tap copies, ``make synth-adc`` gave -4.5 ps with an ideal clock
and +137 ps by the layout estimate, in 263,530.5 um2. The path was in stage 2
of one kernel tone, where bit 14 of the tap copy ``wq_qq_q`` drove about 23
loads toward the real-part pieces. Every box part of a tone now reads a tap
copy of its own, which adds 128 registers a tone. The worst path of ``make
synth-fe`` (+43.4 ps against +73.0 ps before) is in the integrator, which
that change does not touch.

Failing tests
-------------

No test fails in the simulator (``dv/tests/known_failing.list`` is empty).

No test is listed as failing in Verilator
(``dv/tests/known_failing_verilator.list``).

Failures found and fixed
~~~~~~~~~~~~~~~~~~~~~~~~

The failures below were found by the tests and fixed. Each entry gives the
root cause, because several of them bear on what the tests can see. The
coverage run in Verilator (``make coverage``), whose random streams differ
from the simulator's and so give other scenarios for the same seeds, found
the two that name it first:

* A lane's merge FIFO of the ADC build overflowed under a steady stream of
  OVERRUN records on one feedline while the other lanes carried window
  bursts, and records were lost. OVERRUN records now wait at the record join
  for the lane's occupancy and at the expander for credit. ``adc_merge_flood``
  and ``adc_merge_frames`` failed on the former RTL (the overflow assertion,
  a missing capture record, and a round that never became waiting) and pass
  now. Lane 0's merge FIFO held at most 19 records in both.
  Four tests whose OVERRUN timing follows the changed rules
  (``adc_stuck_trigger``, ``adc_swap_late``, ``adc_model_random_6`` and
  ``adc_model_random_26``) failed against the former RTL with the present
  model and pass now.
* A reset asserting inside the write cycle of a kernel tap write could move
  the SRAM's enables inside its setup window and corrupt the whole word.
  The macro's simulation model now corrupts a write whose pins move between
  clock edges, ``kernel_reset_write`` failed on the former RTL (18 of its 24
  cuts left the word unknown) and passes now.
* Two simulation checks stopped legal traffic: the IQ round buffer's slot
  checks after skips spanning half the round range or more
  (``assembler_resync_chain``), and the ADC tagger's bank check for a
  trigger accepted before a swap request took effect (``tagger_adc_swap``).
  Both tests failed on the former checks and pass now.
* The IQ round buffer's slot checks stopped legal traffic when
  resynchronisations whose skips add up to a multiple of 2^16 rounds brought
  an abandoned round's number back at its own slot. A late record of the
  abandoned round was counted for the new round (``a_start_count``), or was
  taken for a live round and clashed with the slot's holder
  (``a_record_slot``). The data and the counters were right. The checks now
  tell a record of an abandoned round by its arrival within one lane
  latency of the skip that abandoned it. ``top_resync_wrap``,
  ``top_resync_wrap_random`` and ``assembler_resync_wrap`` failed on the
  former checks in both simulators and pass now. ``adc_resync_wrap`` puts
  the same kind of chain through the ADC build, whose checks match records
  by generation, and passed before and after. The IQ top-level testbench
  had kept records by round number alone, so the abandoned round's records
  and the new round's mixed, and it now keeps them with the number of
  resynchronisations before them.

* ``adc_ready_writes`` passed in the simulator and did not finish in
  Verilator, where the ``SWAP`` write of its second trial waited for its
  response until the watchdog ended the run. The cause was the testbench. In
  Verilator a non-blocking assignment in a task kept out of line
  (``no_inline_task``) runs as a child process of the caller, and the
  ``disable fork`` that ended the watcher of ``env_swap`` also killed the
  AXI4-Lite master's last ``b_ready <= 0``, so ``b_ready`` stayed high after
  the first trial. In the second trial the design raised ``b_valid`` 6 cycles
  after accepting the write, as in the first, and the held ``b_ready`` took
  it at once, so the master raised ``b_ready`` 40 cycles later for a response
  that had already gone. ``env_swap`` now waits for the watcher with ``wait
  fork``, and the test passes in both simulators and is in the CI list.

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
  top-level test passed in Verilator in the full ``make coverage`` run.
* The unit test ``lane`` failed in Verilator at cycle 30474: a firmware read
  returned a stored word where the testbench's mirror expected 0. The cause
  was the testbench, not the design or a race. It marked every bank word not
  written since reset with X and chose its reads after a reset among the
  words that were not X. Verilator is a two-state simulator and reads X as 0,
  so there every word counted as written, and the read of a word left over
  from before the reset expected 0. The specification leaves the banks
  unknown after reset, so returning the old word is correct. The simulator
  keeps X and never made such a read, so its runs were right. The testbench
  now keeps a written flag per word and fails any read of a word not written
  since reset.
* The unit tests ``regfile_adc`` and ``regfile_adc_2`` failed in Verilator: a
  read of ``CHANNEL_MAP[31]`` returned the 0x00001234 just written where the
  testbench's model expected 0. The cause was the same X marker in the
  testbench, which set the expected data of registers it does not model to X
  and skipped the compare for X. In Verilator the X became 0 and was
  compared. The design was right, and in the simulator the read was never
  checked. The model now keeps the disabled channel-map entries the test
  writes, and a separate flag marks data it does not model.
* We read every unit and top-level testbench for other values that stand for
  "unknown" or "not checked" by X. Only the two above decided an expected
  value. The top-level testbenches' assertions that ports carry no X (bus,
  stream, feedback and trigger ready) always pass in Verilator, so unknown
  values are caught only in the simulator and at gate level. The stimulus
  X of the kernel and NCO unit testbenches is never compared.
* ``adc_model_random_6`` (the ADC model test with 10% overrun triggers and
  four swaps, seed 6) failed in Verilator: feedback port 3 gave an UNMAPPED
  record for channel 29, round 33024, shot 2749 in cycle 31873, a cycle in
  which the reference model expected none. The cause was the reference
  model, in the same way as for ``adc_model_random_30`` in the simulator.
  The Verilator bench of that run had been built before the model learnt to
  resolve a swap at its write response.
* We reran the failing line from that bench with a trace of the model's
  triggers, tags, feedback compares and swaps. The ``SWAP`` write was
  accepted in cycle 31833 and answered in cycle 31839, with the window base
  at 33244 and the highest round at 33243, so ``R_swap`` was 33244 and the
  round condition held at once. The trigger of feedline 3 with mask 0x20
  (tone 5 alone, whose channel is disabled) and round 33024 was accepted in
  cycle 31846. It was not far, and its first sample (127409) lay past the
  model's end of the previous window (127242), so it was not OVERRUN. Its
  one entry was granted in cycle 31848.
* By the sections "Triggers" and "The swap in the ADC build" of the
  interface specification the trigger was swap-late: no window, the OVERRUN
  queue, status UNMAPPED, erasure and the old bank (bank 1). The design's
  record matches this in every field, and it left 25 cycles after the
  grant, by the OVERRUN lane-entry rule. An OVERRUN trigger would give the
  same record on a disabled channel. The bench was built without a trace,
  so the design's own swap-late flag and window end were not looked at. The
  former model learnt ``R_swap`` only from the ``R_SWAP`` read in cycle
  31848, after the acceptance, so it took the trigger as a window of either
  bank and expected the record in cycle 32243. Verilator stops at the first
  error, so that missing record was never reported.
* The design is right. The entry gave exactly one record, and no data was
  corrupted. The model then learnt to resolve the swap at the write response
  when the highest round did not move during the write, and now resolves it
  in the cycle the request takes effect, both of which cover this case.
  We reran the same bench with the former model resolving this one swap at
  its write response (cycle 31839) as the present model does, so that the
  stimulus stayed the same up to that cycle. The model then took the trigger
  as swap-late, expected the record in cycle 31873, and the run passed to
  its end (3,082 records, 115 frames, no error). Resolving every swap early
  changes the stimulus from the first swap on, because the testbench reads
  ``STATUS`` only while the model has a swap pending, so a rerun on the
  present tree does not meet this trigger again.
* Rebuilt from the present tree (``make coverage
  COV_TESTS=adc_model_random_6 JOBS=2 COV_BUILD_JOBS=2``), the line fails in
  Verilator on another check: the round buffer's assertion ``a_owner_kept``
  (slot 1 changed its owner before its round left) at simulation time
  21505, well before the swap above. The design is right there, and the
  failure is Verilator's. A rerun of a bench built the same way with a probe
  of the slot owners shows the restart in cycle 21425 with no slot owned,
  the first round taking slot 0 by 21503, and then the assertion failing in
  21505 for slot 1 and every later slot, none of which had an owner, so its
  antecedent was false for each of them. Only slot 0's antecedent was true,
  so Verilator evaluated the per-slot property of this generate loop with
  another instance's antecedent. The simulator evaluates it correctly in
  every test. The assertion now compares each slot's owner with flops of
  its own loop instance within one cycle, and the out-of-step counts'
  assertions are written the same way. On a bench of the earlier model and
  testbench, so with the stimulus of the failing run, seed 6 of that setting
  passes in Verilator (``make sweep SWEEP_SIMULATORS=verilator``), and the
  line has left the Verilator failing list. It passes in the full ``make
  coverage`` run too.
* The model had one more gap of the same kind. A request takes effect in
  the cycle the block holds ``trig_ready_o`` low, and the write response
  comes at least one cycle later (more when the testbench's bus master
  delays ``b_ready``). A trigger accepted after that cycle and up to the
  response, with its round below ``R_swap`` and the round condition already
  holding, is swap-late, while the model, which had not resolved the swap
  yet, expected a window. The specification fixes that cycle: a swap that
  completes at once shows in ``STATUS.ACTIVE_BANK`` from ``A + 6``
  (``CNT_SWAPS`` in the counter timing), one cycle after the completion, so
  a ``SWAP`` write accepted in cycle ``A`` takes effect in ``A + 5``. The
  model now resolves the request there. Triggers accepted before it take
  the active bank, a trigger accepted in it is an error, and later ones
  follow the bank and swap-late rules, and ``R_SWAP`` must equal the value
  of that cycle. The swap completes in that cycle only with no round opened
  since the restart, and otherwise in ``X`` at the earliest, which is
  ``A + 6`` when the round condition already holds.
* ``adc_swap_effect`` holds ``b_ready`` off for 40 cycles and checks that
  every trigger ready is low in ``A + 5``. In its first trial an old-bank
  window holds the swap, and it accepts swap-late triggers in ``A + 6`` to
  ``A + 9`` and a trigger of ``R_swap`` in ``A + 11``. In its second nothing
  holds the swap, so it completes in ``A + 6``: a trigger below ``R_swap``
  accepted there is swap-late, and one accepted in ``A + 7`` is LATE on the
  new bank. The design gives these records. With the model that waited for
  the response the first trial fails on its first swap-late record, and with
  a model that let the swap complete in the effect cycle the second fails on
  the record of ``A + 6``.

A seed sweep of the ADC model test with 10% overrun triggers and four swaps
(the settings of ``adc_model_random_4``) in the simulator failed for seeds 14
and 26, which are now lines of their own:

* ``adc_model_random_14`` failed because of the reference model, not the
  design. Feedline 3 accepted a trigger with an empty tone mask in cycle
  25322, with bank 0 active and a swap pending (``R_swap`` 48291). Its
  window's last sample came in cycle 25602 and its result left the front end
  in cycle 25616. The round condition already held, and nothing else of
  bank 0 was in flight, so the design completed the swap in
  cycle 25617, the first cycle with no old-bank window running, as the
  section "The swap in the ADC build" of the interface specification
  requires. The model held the bank one cycle longer, as if the window had a
  record to enter its lane, and completed the swap in cycle 25618.
* Feedline 2's trigger of round 48041, accepted in cycle 25618, therefore
  took bank 1 and a window in the design but was swap-late (bank 0, no
  window) in the model. From there the two disagreed on the class of the
  trigger in the expander, which the testbench reported as
  ``trig_ready_o[2]`` high with a full queue in cycles 25619 and 25620, and
  on the shot tags, statuses and banks of the records that followed. The
  model now releases the bank of a window with no tone at its result, a
  model self-test checks that completion cycle, and the line passes.
* ``adc_model_random_26`` failed on the tagger's assertion ``a_swap_bank``
  while the model's checks passed. The assertion was too strict, and the
  design follows the ADC build's rules. The ``SWAP`` write was accepted
  before cycle 16856 and the request took effect in cycle 16859, with the
  window base at 13618, so ``R_swap`` was 13634. Feedline 3 accepted a
  trigger of round 13811 (tone 7) in cycle 16856, before the request took
  effect. With no swap pending it took the active bank, bank 1, and being
  far it did not raise the highest round. Its entry was granted in cycle
  16858 and tagged in cycle 16861, with the swap pending, as an
  OUT_OF_RANGE record of bank 1, at a round above ``R_swap``.
* The section "Triggers" of the ADC build fixes a trigger's bank in its
  acceptance cycle, and the section "Tagging in the ADC build" keeps that
  bank for the records of a far trigger. The record is counted in bank 1's
  records in flight, so the swap waits for its read, and it fills no frame
  position. The assertion checked the rule of the section "Parameter banks
  and the swap", under which the bank of every record is a function of its
  round while a swap is pending. It now lets an entry at or above ``R_swap``
  keep the old bank until an entry of the same expander queue has taken the
  new bank, and the trigger select's own ``a_swap_bank`` still checks every
  trigger accepted while the swap is pending. The model
  cannot tell whether such a trigger came before the request took effect,
  so it leaves that one record's bank open, and the line passes.
* The specification contradicted itself here. The section "Parameter banks
  and the swap" listed the round rule among the properties that hold in both
  builds, and the ADC sections break it for a far trigger accepted before a
  request takes effect, which does not raise the highest round. Its records
  report, and read, the old bank at a round at or above ``R_swap``. The
  section "The swap in the ADC build" now states this case, and the round
  rule is stated for the ADC build only for triggers accepted after the
  request took effect. The design was not changed.

``top_swap_effect`` failed in the simulator on its first run, on the
reference model, not the design. Its first trial (seed 1) restarted the
block, sent UNMAPPED points on every clock and requested a swap, with no
round opened, so the swap completes in the cycle its request takes effect.
The ``SWAP`` write was accepted in cycle 652 and answered in cycle 658, with
``R_swap`` equal to the window base. The design gave the old bank to the
points accepted up to cycle 654 and the new bank from cycle 655 on, which is
what the section "Parameter banks and the swap" of the interface
specification requires with the effect in cycle 657 (``A + 5``), the cycle
before ``CNT_SWAPS`` counts the swap. The model allowed only the new bank
for the points of cycles 652 and 654, whose rounds lay at or above
``R_swap``: for a swap completed at once it dropped the allowance that a
record accepted up to the write response may keep the old bank, which it
makes for a pending swap. It now makes it in both cases, a model self-test
covers it, and the test passes in both simulators. Nine of the ten trials
of that run had one or two such points.

The round buffer's proof of the IQ build without the limit on rounds in
flight that its harness then had (task ``iq_span``) failed in cycle 4, on a
fault of the design, now fixed:

* In its trace a skip of rounds 0 to 32,767 was handed over in cycle 1 and a
  skip of rounds 32,768 to 65,534 in cycle 2, while the next round to emit
  stayed 0. In the chip it stays there while both skips wait in the queue's
  21-cycle delay line, or behind a waiting head round while the decoder is
  stalled. Round 65,535 was handed over to slot 0 in cycle 3, and a record
  of it for position 1 arrived in the same cycle.
* In cycle 4 the end of the newest handover had wrapped to 0, the next round
  to emit, so the buffer kept only the next 2 rounds and discarded the
  record as stale. It should have been written into slot 0, because its
  round had been handed over and had not left. The head flag is always
  raised in the IQ build, so the round's frame read whatever slot 0 held at
  that position.
* The kept range of the section "Round buffer" of the interface
  specification is taken modulo 2^16, while the specification said that a
  record is kept however far a resynchronisation has moved the round
  number. Once 2^16 or more rounds lie between the next round to emit and
  the end of the newest handover, a record of a round more than the excess
  behind that end could be discarded. This trace has exactly 2^16. Two resynchronisations of about
  2^15 rounds each with a round handed over between them reach it with that
  round's records still on their way, which the unit testbench's merged
  long ranges (all skips handed over back to back) do not.
* The ADC build took the same stale check before its owner match, so such a
  record was discarded and counted there too, and its round waited until a
  queue-full drop or a restart.
* The IQ build's round buffer now keeps the round of each slot's owner from
  the handover until the round leaves, and writes a record of that round
  whatever the kept range says, with a handover in the record's arrival or
  check cycle forwarded. In the ADC build an owned slot's owner match now
  decides alone, and a record of the round handed over in its check cycle is
  matched against that token. Records that the range kept before are kept as
  before. The specification now states the rule. Counting the rounds in
  flight and holding a resynchronisation instead was considered and not
  taken, because it would change the tagger's behaviour at the ports.

Four tests reach the case, and each fails on the round buffer before the
change and passes with it, in the simulator and in Verilator:

* ``assembler_span`` runs the trace above in the assembler's testbench, with
  the record in the handover cycle and one cycle after, the same behind a
  waiting head and a full output, and a span of 2^16 + 66 rounds in which a
  round's records arrive after the newest handover. Before the change every
  case discarded records of its round, and in three of the four the frame
  read what the slot held before.
* ``assembler_adc_span`` runs the first two of these and a span of
  2^16 + 2 rounds in the ADC build's assembler. Before the change the round
  never became waiting.
* ``top_wide_resync`` hands over a final round after a range of 2^15 rounds
  and four more ranges behind it while its records are on their way, behind
  a waiting head and a stalled decoder. Before the change 13 of its records
  were discarded and its data entries were wrong. Its other trial, three
  ranges and a final round 65,600 past the head, passed before the change
  too.
* ``adc_wide_resync`` does the same in the ADC build with two ranges. Before
  the change the round waited for its records until the run stopped.

The round buffer's harnesses no longer limit the rounds in flight, and every
round buffer task of ``make formal`` passes without the limit (see the
verification notes, Formal proofs). Task ``iq_kept`` fails on the round buffer
before the change, as ``iq_span`` did, and so does the ADC build's new rule
that a record of a slot's owner is written (run in task ``writes`` for that
check, and proved unbounded in task ``slots``). Each
cover task reaches 2^16 or more rounds in flight with a record of a handed
over round written, which the buffer's range alone took as stale. The
assertion ``a_owner_written`` checks the rule in every simulation, against
slot owners that it keeps from the ports.

In the earlier full ``make coverage`` run, on the RTL before the round
buffer's owner rule, ``adc_out_of_step`` failed in Verilator only:
``OUT_OF_STEP`` read 0x7 where the test expected no bit of the three
feedlines in step. The testbench was wrong. In the phase where the test
feedline runs 40 rounds ahead, the feedline with the longest window drifted
one window behind the others, so two of its far triggers (rounds 43876 and
43877, accepted in cycles 18631 and 18715) had no in-range entry between
them. Their lead entries pair, and the block resynchronised to that
feedline's rounds in cycle 18717, as the section "Tagging in the ADC build"
of the interface specification requires, and the model did the same. The
other three feedlines then were out of step, and their 16th stray lead
entries set their bits. The test now places the other feedlines' windows
before each far window of the test feedline, so in-range entries lie between
its far lead entries. It passes in the simulator and in Verilator (seeds 1
to 4 on a bench built from the fixed tree, and in the full run on the
release RTL). The simulator's random streams had never placed two far
windows back to back.

While a further ``always`` block stood in the ADC testbench module, the
random streams of the test sequence moved, so ``adc_model_random_2`` and
``adc_model_random_3`` ran new stimulus. Both failed in the simulator, and
both for one reason: the reference model takes every round's timer to expire
exactly ``TIMEOUT`` cycles after its opening, the earliest cycle of the
interval that the section "Rounds" of the interface specification allows. In
both runs the design's timer expired one cycle later, inside the interval.
The design is right in both, and the model is not. We traced both runs in
the simulator (``make test TESTS="adc_model_random_2 adc_model_random_3"``,
with a trace of the model's tags, closes and window base, and a probe of the
trigger select's window base and swap-late flags for the second).

* ``adc_model_random_2`` (``TIMEOUT`` 4096): round 38321 was opened by the
  grant of feedline 0's entry of channel 0 in cycle 13049, so its timer may
  expire from cycle 17145 to 17169. Feedline 2 accepted a trigger of round
  38321 (mask 0xBF) in cycle 17138. Its entries of channels 16 to 20 were
  granted in cycles 17140 to 17144 and are NORMAL in both. The entry of
  channel 21 was granted in cycle 17145, the first cycle of the interval. The
  model had closed the round in cycle 17144 and expected LATE. The design
  found the round open and gave NORMAL (feedback in cycle 17382), and the
  entry of channel 23, granted in cycle 17146, LATE, so its expiry was cycle
  17146. The frame of round 38321 then carries channel 21's measurement
  (0x0079) where the model expected a timeout erasure (0x0100), and at the
  end ``CNT_LATE`` reads 180 and ``CNT_TIMEOUT`` 259 against the model's 181
  and 260. Record, frame and counters agree with the round found open, as
  the specification requires.
* ``adc_model_random_3`` (``TIMEOUT`` 4096): a swap was pending with
  ``R_swap`` 44038 (effect cycle 25258). Round 44037, the last below
  ``R_swap``, was opened in cycle 22072 and closed by its timer. The model
  closed it in cycle 26167 and handed it over in 26172, so its window base
  reached 44038, and the round condition held, in cycle 26172. In the design
  the base reached 44038 in cycle 26173, which is the handover that follows
  an expiry in cycle 26169, inside the interval. Feedline 1 accepted a
  trigger of round 44013 (mask 0xFF, first sample 104708) in cycle 26172. The
  design saw the round condition not yet holding and gave the trigger a
  window on the old bank, as the section "Triggers" of the ADC build
  requires for that base. The model took it as swap-late, with no window and
  its entries in the OVERRUN queue. The next trigger of feedline 1 (round
  44014, first sample 104714, cycle 26174) then lay inside that window, and
  both sides took it as swap-late. The model expected round 44013's
  swap-late records on ``fb_o[1]`` from cycle 26205, and the design gave
  round 44014's from cycle 26207, so every later record of that feedline,
  and its expander queues (``trig_ready_o[1]`` low with room in the model's
  view in cycle 26279), differ from the model's.
* The model's check for the first case names it (an entry that met its round
  within the timer's interval). The second is the case listed under ADC
  build below, a swap-late trigger judged by the model's own window base
  after a round closed by its timer.
* The model now keeps the interval open. It keeps each legal outcome (an
  entry finding its round open or closed, a handover in one of several
  cycles, a trigger in range or far, swap-late or not) as a state of its
  own, and the first feedback record, frame, ``STATUS`` read, end-of-run
  counter or ``trig_ready_o`` that tells them apart drops the others. On a
  bench with the further block restored, both lines fail with the former
  model and pass with the present one. ``adc_model_random_61`` fails with
  the former model on the committed bench, where an entry of round 25721
  finds its round open, and passes now. Seeds 41 to 60 of the three random
  model settings pass with the present model in the simulator.

* The ADC environment ended a test on the errors it counted and on those
  that model calls returned, but never read the models' own totals, so an
  error raised inside a model call that returns none (the step, a refused
  swap, a restart) did not fail the test. A directed test's first version
  showed it: the model reported one error and the test passed. Every ADC
  test now fails on a non-zero total of the block model or the statistics
  model. The one model check this exposed was wrong: it took every refused
  ``SWAP`` write met by a resolved pending swap as an error, also when the
  write met an older swap and was refused by the rule. It now reports only
  a refusal of a write whose own request took effect. All 47 ADC top-level
  tests pass in the simulator with both changes. The IQ environment has
  always added the model's total.

Coverage
~~~~~~~~

* ``make coverage JOBS=3`` on the release RTL passes all 138 tests of the
  list, gives 99.2% of lines and 98.3% of branches in the IQ build, 99.4% and
  98.7% in the ADC build, and 99.4% and 98.7% in the whole of ``rtl/``, and
  reaches every cover point (40 of the IQ build, 75 of the ADC build). It
  took 86 minutes on a shared machine of 8 cores. Its builds took 4,712 CPU s
  (2,363 s wall) and its runs 4,591 CPU s (2,788 s wall). The run is not in
  CI, so a change after it is held only to ``make coverage-ci``.
* In the coverage run the ADC build's bind of the swap mid-round point read
  the tagger's held flag by a name that the ADC top does not declare. The
  simulator took it as an implicit net that nothing drives (unknown in every
  cycle of a run with the cover points compiled in), and Verilator built the
  coverage model with it, so the point could not be reached whatever the
  test. The bind now reads the flag in the core. No check catches a bind
  that names an undeclared signal.
* Before ``adc_zero_gap`` and ``adc_accuracy_2`` joined its list, ``make
  coverage-ci`` passed every test and gave 99.1% of lines and 97.9% of
  branches in the IQ build, 99.3% and 98.4% in the ADC build and in the whole
  of ``rtl/``, and missed one cover point, the ADC build's likelihood tie. The
  two tests reach it in the full run (once each), which is why they were
  added.
* In Verilator the ten ADC tests of the CI list no longer run the same
  stimulus for a given seed since the ADC environment's tasks are out of
  line. All pass before and after with the same cover points, but their
  cycle counts differ by 4 to 4,023 cycles and their records' LLRs differ.
  The environment's tasks draw most of the random settings of the ADC tests,
  which points at the order of the random draws, but the cause was not
  found. The IQ tests compared run the same stimulus, and the simulator runs
  the testbenches as before.
* The shared tasks of the top-level testbenches are kept out of line in
  Verilator (``no_inline_task``), with its ``IMPURE`` warning waived (see the
  verification notes, The coverage run). The AXI4-Lite master's
  non-blocking assignments then take effect one scheduling pass later in
  the same time step, and the register file's combinational handshake terms
  are evaluated again after them. Four IQ tests run on the models before
  and after the change with the same seeds gave the same logs and the same
  counts at every point but the register file's sequence block (lines 457
  to 501 of ``zq_regfile.sv``), whose combinational lines are now evaluated
  more often. One of its branches (a response not yet taken) is counted in
  these tests only through such an evaluation between the two passes. The
  register file's unit testbenches, which are unchanged, reach that branch
  themselves (20,091 and 26,571 times), so no figure changes. Still, the
  counts of combinational lines that read the AXI4-Lite request in the
  top-level testbenches can include states that the design never held at a
  clock edge.
* The coverage testbenches are compiled at ``-O1`` (both top-level benches
  and the feedline, NCO mixer, sample ingress and statistics benches) or
  ``-O0`` (the other 15), by the build and run CPU time measured per bench on
  the CI list (see the verification notes, Build and run times). Summed at
  those levels the list takes about 4,940 CPU s, 3,630 of builds and 1,310
  of runs, measured in pieces at loads of 8 to 27 on a shared machine
  (``make coverage-ci COV_OPT=-O0``, ``make coverage-ci COV_OPT=-O1`` and
  ``make coverage COV_OPT=-O1 COV_TESTS=...``, ``JOBS=2``). This is not a
  clean-clone run, and it is more than the 4,613 CPU s of the earlier run
  at ``-O1``, whose list lacked seven of the present tests (372 CPU s of
  ADC runs at ``-O1``).
* Not every bench was measured at every level. Seven of the 15 ``-O0``
  benches were compiled at ``-O1`` and one of them run, the ADC swap
  testbench was taken at ``-O1`` from the earlier run, and the ``-O0`` run
  was stopped after 5 of the 16 ADC tests. ``-O2`` was measured on the IQ
  top bench and the feedline bench only (``make coverage COV_OPT=-O2
  COV_TESTS=...``), and ``-Os`` not at all.
* The test tasks of the top-level testbenches and the tasks of the detector
  assembler's unit testbench are still copied by Verilator.
* The ADC top is built twice in the list, in its own testbench and in the
  ADC swap testbench, which together take about 1,660 CPU s of builds.
  Building it once would need the swap test in the ADC top's testbench, a
  change of testbench that was not made.
* Of the other CI steps, ``make mutants-equiv`` took 357 CPU s (all four
  proofs pass), ``make lint`` 84 and ``make elab`` 3, each timed once with
  ``JOBS=2`` at a load of 7 to 26. ``make test``, ``make mutants`` and
  ``make formal`` were not timed one by one. A clean-clone run of
  ``.ci/run`` at the new levels reported 9,335 CPU s in total (see
  Sign-off). ``make mutants`` runs each of its
  tests once without a fault, as a control, which repeats 16 tests of
  ``make test``.
* A bench's ``times`` file holds the last build only. A later run that finds
  the bench up to date writes the skipped steps' times (under a second) over
  the real ones, and two runs that build the same bench folder at once
  collide. The figures must be read before the next run.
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
  place, so 30 rows were then active.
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
  part products of each Re and Im piece in stage 2), and m059 was drawn for
  the kernel filter in its place. Over the 56 rows then active, ``make
  mutants`` gave 51 killed, 3 proved equivalent and 2 waived.
* Six rows were drawn for the tagger's count of stray lead entries (m060 to
  m065, seed 60, in the tagger's share), so 62 of the 65 rows were then active.
  They were run alone, one job, from a table of those six rows (``make
  mutants MUTANTS_TABLE=... MUTANTS_ARGS=tagger JOBS=1``): five killed and one
  proved equivalent. ``tagger_adc_out_of_step`` kills four. m064 resets
  ``stray_q`` to all ones, so every feedline counts one stray lead entry too
  many after reset. The unit case starts with a restart, which hides it, so
  its row names ``adc_stray_clear``, whose first phase runs from reset
  without a restart. m065 resets ``in_step_q`` to all ones, which only clears
  counts that are 0 in the cycle after reset. It survived its test and is
  proved equivalent by k-induction in SymbiYosys from reset with the reset
  free (``m065.sby``, which ``make mutants-equiv`` passes with the other
  three proofs). With these rows ``make mutants`` gives 56 killed, 4 proved
  equivalent and 2 waived, in a clean-clone run of ``.ci/run``.
* One data row was drawn for the IQ build's keep rule in the round buffer
  (m066, seed 1, in the assembler's share) and run alone from a table of
  that row (``make mutants MUTANTS_TABLE=... MUTANTS_ARGS=assembler
  JOBS=1``). ``assembler_span`` kills it. Run the same way with other tests
  named, ``assembler`` and ``top_queue_full`` pass with the fault in place
  and ``top_wide_resync`` fails. A control row was not drawn there, because
  with one control row every seed from 1 to 300 draws a line of the ADC
  build's part of the file. With m066, ``make mutants`` in a clean-clone run
  of ``.ci/run`` gives 57 killed, 4 proved equivalent and 2 waived over the
  63 active rows.
* m050 left the table because its line is gone (the record join's lane
  occupancy count added a second line of the same text), and m067 was drawn
  for the record join in its place (seed 67, one control row). Run with the
  trigger path and lane shares (``make mutants MUTANTS_ARGS="-u adclanes
  trigpath" JOBS=2``), ``join_1`` kills m067 and every other row of those
  shares keeps its outcome, m048, m049 and m051 at their moved lines.

Weaknesses
----------

* The specification's "Counter timing" gives every register read the state
  of cycle ``R + 2``. ``CAPTURE_STATUS`` is now specified and tested at
  ``R + 3``, and reading the RTL the other statistics registers take the
  same later path, which no test measures and the specification does not
  yet say.
* The "Round buffer" section allows records of abandoned rounds to be
  discarded while 2^16 or more rounds are in flight, without defining which
  rounds count from which cycle. The IQ model therefore bounds
  ``CNT_DISCARDED`` from above only in those runs. No test reaches a record
  that lies outside the range and carries the number of the round that owns
  its slot, which the section has written and hidden and not counted.
* The assembler testbench's case placed by the chip's timing
  (``assembler_resync_chain``) delivers a point's record 22 cycles after the
  point's acceptance, where the chip takes 23, so it does not reach the
  chip's exact timing of a record against a skip report. The random skips of
  ``assembler`` send the last record of an abandoned round in the last cycle
  of the round buffer checks' window, 3 cycles later than the chip can.
* The ADC model takes a queue-full drop behind a stalled decoder from a
  record's feedback cycle with a 48-cycle allowance. An OVERRUN record held
  for room in the merge can leave the merge about 128 cycles after its
  feedback cycle, so ``CNT_DISCARDED`` could fall outside the model's range
  in a test that joins a stalled decoder to an OVERRUN flood. No test does.
* The merge flood tests (``adc_merge_flood``, ``adc_merge_frames``) were run
  in the simulator only, not in Verilator.

* The ADC model's summary line on swap completion ("seen up to N cycles
  after the rule allows it") can print a figure left from an earlier swap
  when the completion is resolved through the timer interval. It is a
  report only and decides no check.
* A ``TIMEOUT`` or ``FEEDLINE`` write refused by the cross rule while the
  block is enabled is not checked to stay out of ``CNT_REFUSED``, and no
  test resets the block in the middle of an AXI4-Lite transaction.
* The IQ top-level testbench keeps the records of each round by its 16-bit
  number and the number of resynchronisations before them, until the round's
  frame leaves, and after a gap frame of 2^15 rounds or more it keeps only
  the 64 rounds after the gap and the rounds opened since the newest frame's
  resynchronisation. A top-level test can
  therefore not hand over a round whose number is still held by a round in
  the output FIFO, which a span of exactly 2^16 rounds behind a waiting head
  needs. ``top_wide_resync`` keeps its final round clear of those numbers,
  and the exact trace runs in the assembler's testbenches only.
* The ADC model matches the rounds and ranges of a gap frame to its queue by
  16-bit serial differences, so it cannot take a gap frame whose merged range
  spans 2^15 rounds or more. ``adc_resync_wrap`` therefore runs its chains of
  skips with the decoder ready, and the stalled-decoder case of a chain that
  adds up to 2^16 rounds runs at the IQ top and in the assembler's
  testbench only.

* No top-level test of the IQ build restarts with a swap pending. A restart
  needs a drained block, and there every round below ``R_swap`` has been
  handed over, so a swap completes within two cycles of the request's effect,
  before the ``SWAP`` write is answered and the next write can be accepted.
  The tagger's unit test and the cover ``c_swap_restart`` of the swap proof
  reach the case. Once the round condition holds, an IQ build swap completes
  within a cycle, so its keeping the condition shows at the ports only when
  a resynchronisation moves the window base in that cycle, and no test aims
  at it.
* ``disable_stream`` holds ``b_ready`` high, so the response of the write that
  clears ENABLE is taken in its first cycle. Whether a point may still be
  accepted while that response waits for ``b_ready`` is not tested.

* A stray lead entry near a clear of its ``OUT_OF_STEP`` bit may be counted
  on either side of the clear, as the specification allows. The design lets
  the clear win when both fall in one cycle, and the tests allow either.

* Between synthesis runs with no change to the paths concerned, the
  ideal-clock figure has been seen to move by more than 100 ps, because
  synthesis sizes cells against its layout estimate only and builds adders
  for area where that estimate shows room. Synthesis now aims at 92% of the
  period by that estimate (see Build tools, the tools' notes), which keeps a margin
  but does not remove the cause. The feedback latency of the IQ build is 24
  cycles, the limit, so no stage can be added on the feedback path.
* The tagger checks only the oldest open round against its timer each cycle,
  so rounds opened together close on consecutive cycles. This stays inside
  the specified interval of ``TIMEOUT`` to ``TIMEOUT + 24`` cycles.
* Inside that interval the reference models of both builds follow the design's outcome, so a
  fault that closes a round early but still inside the interval would not be
  seen.
* Swap-late records (records of rounds below ``R_swap`` while a swap drains)
  carry no hard decision for active reset: their erasure flag is set and
  their hard decision is 0. This lasts at most two cycles in the IQ build and
  up to 1,240 cycles in the ADC build, where a swap-late trigger also opens
  no window. The specification tells the feedback consumer to treat such a
  record as a missing measurement.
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
* The specification fixes the queue-full drop at 31 entries of waiting
  rounds and skipped ranges, each counted from 21 cycles after its handover
  or report. It does not say whether a round being emitted still counts. The
  model requires the drop with the lower count: an emitted round is an error
  when 31 entries counted from it surely entered the queue before the
  emitter can have taken it (rounds that a resynchronisation may have
  abandoned are left out). It allows a drop that the DEPTH rule does not
  explain with the higher count: 31 entries from the dropped round, the
  entries of its gap frame ahead of it and a round being emitted, by the
  latest cycle the drop can have happened.
* Behind a stalled decoder that latest cycle is close to the gap frame's
  transfer, because no port shows a drop earlier, so the model would let a
  queue-full drop come early there. ``top_queue_full`` sees that through
  a copy of the queue of its own, which predicts every drop, the merged gap
  frame, the gap frames of the ranges left and ``CNT_DROPPED_ROUNDS``. It
  drives the queue to 31 entries with 16 rounds waiting (``DEPTH`` 16), so
  only the queue-full rule can drop there. No IQ test makes a queue-full drop
  while the decoder takes frames, so the cycle of such a drop is checked only
  within the model's bounds.
* The boundary of a queue-full drop (a record that reaches the assembler one
  or two cycles before its round is dropped) cannot arise in the IQ build,
  where a queue-full drop takes only the oldest waiting round, and a round
  waits only once every record the tagger counted for it has reached its
  slot.
* On the release tree ``make sweep`` has run all eight random settings in
  the simulator over seeds 1 to 20 (160 runs, ``make sweep
  SWEEP_SIMULATORS=sim JOBS=2`` in parts of ten and five seeds), and in
  Verilator over seeds 1 to 3 (``make sweep SWEEP_SIMULATORS=verilator JOBS=1``,
  one seed a run) and 35 to 40 (``SWEEP_FIRST=35 SWEEP_SEEDS=6 JOBS=6``), 72
  runs in all. None failed. The simulator's seeds 21 to 40 and
  Verilator's seeds 4 to 34 were not run on the release tree. The
  run times are in the verification notes (Runs outside CI).
* Before that, all eight settings had run over seeds 1 to 40 in the
  simulator on earlier models (320 runs). Six settings (the IQ build's
  three, and the ADC build's random, model-random and jump settings) gave
  one failure, the jump setting with seed 30, a fault of the reference
  model, now ``adc_model_random_30``. The settings with OVERRUN triggers and
  swaps and the stress setting failed for seeds 14, 26, 38 and 40 of the
  first. Seeds 14 and 26 are now ``adc_model_random_14`` and
  ``adc_model_random_26`` (see `Failing tests`_), and with both fixes seeds
  38 and 40 pass.
* Verilator's seeds 1 to 34 of all eight settings had run on the release RTL
  with the ADC model from before it kept the timer interval open (272
  runs). Two of those runs failed, both on that model's earliest timer
  expiry, and neither seed is a line of the test list. The earlier runs over
  seeds 5 to 11, on benches built before the testbench tasks were kept out
  of line, gave other stimulus.
* Seed 13 of the ADC model test (the setting of ``adc_model_random_1``)
  failed on the model's own check for an entry that met its round within the
  timer's interval: feedback port 2 gave a NORMAL record for channel 18,
  round 52990, shot 750 in cycle 17452, where the model expected LATE.
* Seed 26 of the jump setting (that of ``adc_model_random_3``) failed on
  feedback port 3, where a swap-late record of channel 28, round 63248, shot
  2539 came in cycle 26524 and the model expected none. We reran it on a copy
  of the bench with a traced model and a probe of the swap controller and
  the front ends' bank flags, which left the stimulus as it was. Round 63248,
  the last below ``R_swap`` (63249), was closed by its timer, and the design's
  round condition held one cycle after the model's handover in cycle 26348.
  Feedline 3 accepted a trigger of round 62382 with an empty tone mask in
  that cycle. The model took it as swap-late, and the design gave it a window
  on the old bank, as the section "Triggers" of the ADC build requires for
  that window base. That window held the swap until about 17 cycles after
  the model had completed it (cycle 26495), so feedline 1's trigger of round
  62908 in cycle 26497 was swap-late in the design and a window of the new
  bank in the model. Its entries then took the OVERRUN queue in the design
  and the window queue in the model, and the swap-late entries of
  feedline 3 were granted earlier in the design than the model expected. The
  design follows the specification. This is the case of a swap-late trigger
  judged by the model's own window base after a round its timer closed,
  which the empty tone mask hid until the swap completed.
* With the model that keeps the timer interval open, seeds 13 and 26 of
  both settings pass in Verilator (``make sweep SWEEP_SIMULATORS=verilator
  SWEEP_TESTS="adc_model_random_1 adc_model_random_3" SWEEP_FIRST=13
  SWEEP_SEEDS=1``, and the same with ``SWEEP_FIRST=26``).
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
* The IQ build's margin with an ideal clock is 23.9 ps by ``make synth``
  (see Missed targets), on the tagger, and the equivalence targets'
  own netlists miss on the tagger's window base (see Sign-off).
* The IQ build keeps its slot owners' rounds in 2,048 flops (about 9,000
  cells), read by a 128-way select as a record arrives. A register-file
  macro behind the RAM wrapper would hold them in less area, with the
  handovers in the read cycle forwarded as now.
* The integrator decodes the window control a cycle ahead and takes it from
  32 registered copies (one for each half of every tone's I and Q sums). Like
  the other register copies in the mixer, the oscillator, the kernel tone and
  the likelihood, they stay apart only by the keep attribute. A synthesis run
  that joined them would bring the fan-out back.
* The carry into the upper half of the ingress's high word count is tested
  only by forcing the counter in the ingress unit testbench, because a natural
  wrap takes 2^39 cycles. In Verilator the force is built with its
  ``MULTIDRIVEN`` warning waived (see the verification notes, The coverage
  run).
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
  of register checks beyond their common AXI4-Lite manager, and the two RAM
  wrappers repeat their macro tiling. The two tops share only their reset
  synchronizer and core hook-up, which each build needs. Of what the release
  added, the round buffer's formal harness restates the buffer's slot rules
  as its model of the inputs, and the new assertion code of the round
  buffer and the out-of-step counts reads like counter code elsewhere. The
  two round buffer harnesses now include one file for what they shared
  (the model of the tagger and the queue, the rounds in flight, the
  positions sent, their common input rules and the mask read check). Their
  record rules, arrival bits and properties differ by build and stay in
  each harness, where the records on their way and the cover point of 2^16
  rounds in flight still read alike. The model self-test repeats its
  stray-entry sequences. The round buffer's owner rule for the IQ build
  repeats the shape of the ADC build's owner registers (the per-slot owned
  flags and the owner read with a handover forwarded) instead of sharing
  one section. The ADC build also keeps its own registered copy of the
  handover token beside the shared handover registers that the IQ build's
  owner rule reads, so the round and slot of a handover are held twice
  there. Merging either would change the netlists that the sign-off runs
  were made on, so it waits for the next RTL change. The owner checks
  ``a_owner_written`` and ``a_put_owner`` keep a third record of each
  slot's owner in the assertion section, built from the ports. It is kept
  apart on purpose, because the checks must not read the registers they
  check. The ADC model's checks of a trigger ready and of a counter read
  now share one helper that keeps the outcomes agreeing with the port. The
  scan has not been run again since these changes.
* The package's row product works at the widest parts in use (10 rows, 20
  bits), and each caller keeps the low bits it needs. Synthesis then merges
  the rows into the following sum only where the cut comes after that sum. A
  cut before it cost the kernel tone about 20 ps in a feedline run.
* ``CNT_STAT_OVERFLOW`` is read by the testbench only at quiet points, so its
  delay bound of 16 cycles is not checked. A saturating record needs 131,072
  records of one entry first, which would make a test of the bound take
  minutes. ``stat_skipped_timing`` holds ``CNT_STAT_SKIPPED`` to the bound, with
  a skipped record on every clock and clears at random phases.
* The statistics add about 24,800 um2, mostly 62 register-file macros.
  Packing two bins per 64-bit word would halve the histogram's macros.

ADC build
~~~~~~~~~

* A feedline whose rounds lie 32 or more past the window after a
  resynchronisation, or behind it, stays OUT_OF_RANGE (or LATE) for as long
  as the other feedlines send in range, which is the specification's limit.
  Its checks then become timeout erasures in every frame, and only
  ``CNT_OUT_OF_RANGE``, ``CNT_TIMEOUT`` or ``CNT_LATE`` show it, and
  ``OUT_OF_STEP`` names the feedline after 16 consecutive stray lead entries,
  so firmware can bring it back by a restart (``adc_out_of_step``).
* A resynchronisation pairs two triggers of one feedline, not two entries, so
  that one stray far trigger cannot move the window. After an outage the
  rounds of the first two triggers of the feedline that pairs first are both
  lost, one round more than pairing entries would lose.
* The ADC model keeps each outcome of a round's timer interval as a state of
  its own until a feedback record, a frame, a counter read at the end of the
  run, a ``STATUS`` read or ``trig_ready_o`` tells them apart. More than 64
  states at once fail the test. Seeds 41 to 60 of the three random model
  settings kept at most 9. An OVERRUN entry inside the interval is taken as
  finding its round open, and ``CNT_TIMEOUT`` may be one higher for each such
  entry. Where the window base may or may not have passed an OVERRUN entry's
  round, the stray-lead count takes the in-range status. Where no port
  depends on it, the model takes the earliest handover of a round its timer
  closed. This covers the DEPTH check, and a swap whose round condition comes
  from such a handover and that no trigger depends on: it completes once the
  condition holds in every state. The drain wait and end-of-run checks read
  the records and frames still outstanding from the first state kept.
* Where the specification leaves a choice the ADC tests check invariants:
  the cycle of a DEPTH drop only through round order and once-only, swap
  completion in the first cycle the rule allows as the model
  counts it, within a read's sampling of 8 cycles (25 more where the window
  base came from a round its timer closed, counted from the cycle the round
  condition holds in every outcome the model keeps), and ``CNT_DISCARDED`` and
  ``CNT_REFUSED`` as ranges near a queue-full drop and raw accesses.
* In the random ADC tests only about one classified record in eight has an
  LLR short of saturation, so the double-precision check covers little of
  the LLR range there. The generator's trace noise is white and every tone's
  noise reaches every other tone's point through the mixer, so by our
  estimate each point carries the noise of all eight tones and lies farther
  from its state's mean than the mixture says. ``make accuracy-adc`` fits
  the LLR scale of most channels, and still only 34% to 42% of its LLRs are
  under 15 nat (the others lie at 15 nat or beyond, where the limit does
  not apply). The swap and restart tests use
  kernels of at most 24 taps.
* ``adc_swap_mid`` loads the new shadow bank after it has queued the
  triggers of a round, and the load takes thousands of cycles against their
  lead of 40 to 64 cycles. Its requests therefore come after the round has
  been handed over, not within four cycles of one of its triggers as it
  intends. A run of it with the tagger's held flag traced (seed 1, 6 rounds)
  had none of its three requests meet a held round. It still checks
  ``R_SWAP`` and the banks by round for requests between rounds.
  ``adc_swap_mid_round`` makes the requests between and beside the triggers
  of an open round.
* ``trig_ready_o`` is checked in every cycle against the expander's room
  rule, except that a ready held low with room is not flagged while a
  ``CTRL`` or ``SWAP`` write is outstanding, because the testbench does not
  see the cycle in which such a write takes effect. Only ``adc_swap_effect``
  checks the readies in the effect cycle of a ``SWAP`` write.
* The specification fixes the queue-full boundary by the cycle in which a
  record leaves the merge. The model runs the merge cycle by cycle and the
  statistics model takes every record in the cycle it leaves, but the model's
  queue-full drop still takes the feedback cycle for a record's arrival, so
  it holds ``CNT_DISCARDED`` to a range near a queue-full drop, and no
  top-level test aims at the boundary cycle. Only the assembler's own
  testbench checks it. The environment takes the merge order from the first
  outcome of the timer's interval that the model keeps.
* The one-bank check of every test groups records by reset and by the
  generation in which the model tagged them, which the ports do not show.
* The model takes ``R_swap`` in the cycle the request takes effect (see
  `Failing tests`_). A resynchronisation granted one to three cycles before
  that cycle sets the highest round only four cycles after its grant, so the
  model leaves it out there. Only the model's self-test places a swap
  request there, and no top-level test does.
* The tagger's ``a_swap_bank`` lets an entry at or above ``R_swap`` keep the
  old bank while a swap is pending, until an entry of the same expander queue
  (the window or the OVERRUN queue of its feedline) has taken the new bank.
  A trigger accepted before the request keeps the old bank whatever its round
  (see `Failing tests`_), and the tagger does not see when a trigger was
  accepted, only that each queue passes its triggers in order. Until then the
  bank of such an entry is checked only by the trigger select's assertion,
  for triggers accepted while the swap is pending, and by the model.
* The model lets an ``OUT_OF_STEP`` read accepted 2 to 7 cycles after the
  grant of a feedline's 16th stray lead entry show the bit or not, and lets
  every stray lead entry granted within 8 cycles of a W1C write's acceptance
  count before the clear or after it, a 16th just before it winning over
  the clear, as the specification allows. It keeps every state these choices
  leave open, so a fault that moves a set or a clear only inside those bounds
  is not seen. Two W1C writes of one bit less than 17 cycles apart are not
  modelled and fail the test, and a read accepted between a write's
  acceptance and its response may show the bit either way.
* ``adc_stray_clear`` aims a clear at every offset from 12 cycles before to
  12 after the grant of a 16th stray lead entry. With seed 1 the set won in
  one of the 25 clears, the entry counted before the clear in 13 and after it
  in 11 (``make test TESTS=adc_stray_clear``). Its own checks take the grant
  of a lone trigger's only entry to be two cycles after the trigger's
  acceptance. The other tests compare ``OUT_OF_STEP`` with the model only
  once drained, or, in ``adc_out_of_step``, clear the bit only while the
  feedline sends nothing.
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
* The register file and assembler testbenches of the two builds share their
  AXI4-Lite manager and their DUT harness, and keep their own register
  models, stimulus and monitors.
