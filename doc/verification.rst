Verification
============

Every test of both builds runs in the simulator (``make test``) and, for line,
branch and functional coverage, in Verilator (``make coverage``). The tests,
their stimulus and their checks are described with each testbench. This note
covers how coverage is measured, the cover points that the tests must reach,
and what is left out.

The coverage run
----------------

``make coverage`` takes every line of ``dv/tests/tests.list`` (or the names in
``COV_TESTS``) and groups the lines by testbench, a file list with its top.
Each testbench is built once in Verilator with ``--coverage-line`` and
``--coverage-user`` and runs all its lines from that one model, each with its
own seed (``+verilator+seed+N``) and plusargs. Its C sources are those named
on its lines. A run passes on its exit code, and on the SciPy checks of the
LLR and spur dumps it leaves, as in the simulator.

Verilator writes each model in files of at most 20,000 statements and
functions of at most 2,000 (``--output-split``, ``--output-split-cfuncs``),
and its make compiles them with ``COV_BUILD_JOBS`` jobs. The level is set
per testbench (see Build and run times below): ``COV_OPT_BENCHES`` names the
testbenches compiled at ``-O1`` (the two top-level testbenches and those of
the feedline, the NCO mixer, the sample ingress and the statistics), and the
others are compiled at ``COV_OPT`` (``-O0``). The test sequence of a top-level testbench is one coroutine that
no split can cut (6.9 MB of C++ in the IQ build, 10 MB in the ADC build), so
a file over 4 MB is compiled without optimization, as the slow files are. The
objects
of Verilator's own runtime are the same for every testbench and are compiled
once. Verilator skips its own step, and its make the compiles, when no source
has changed. Each testbench records the wall and CPU time of both steps in
``times`` beside its model, and each test its CPU time.

The data of the passing runs are merged per testbench and then over all of
them into ``build/coverage/coverage.dat``. A point is counted once per source
location, however many instances, parameter sets or testbenches reach it.
``summary.txt`` gives each file of ``rtl/``, the files of each build's file
list, and the whole of ``rtl/``. A file of a build's list that no testbench
elaborated, or that has no line or branch point (a package, for example), is
listed as ``no point`` and counts toward no figure. ``annotated/`` marks the
lines never reached (``%00``). ``--report`` sums up the runs already in the
output folder again, without a build or a run.

The run fails when:

* a testbench does not build, or a test fails that is not listed in
  ``dv/tests/known_failing_verilator.list``;
* lines or branches of the IQ build, of the ADC build or of the whole of
  ``rtl/`` fall below 90%, or a build's top file has no point, which means
  that none of its top-level tests ran;
* a line of the coverage data cannot be parsed, or a report is missing;
* a cover point below is not reached.

Testbench tasks out of line
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator copies a task into every place that calls it. Copied, the tasks of
the testbench environments and of the AXI4-Lite master made the test sequence
of each top-level testbench one coroutine of 370,000 lines (28 MB of C++ in
the IQ build, 25 MB in the ADC build), and Verilator's own step took 11 to 16
CPU minutes on it. These tasks now hold the metacomment ``/* verilator
no_inline_task */``, and each testbench's notes give the rule for new tasks.

Verilator warns (``IMPURE``) that such a task reads and writes variables
outside itself, which it may not order as a copied task, and
``dv/coverage.vlt`` waives the warning for the testbenches. We checked the
cases it is about:

* The tasks out of line write the testbench's own state, which only
  procedural code reads, and drive the agents' outputs with non-blocking
  assignments. Verilator applies those through an event of its own and then
  evaluates the DUT logic that reads them again (the register file's
  handshake terms), where the copied tasks had it evaluated in the NBA region.
  We compared, for every variable that a scheduling region of either IQ
  model computes, the region and triggers, and found no other difference.
* A task that writes the reset or an input of the DUT with a blocking
  assignment stays inline, with its callers (``reset_block``, ``env_reset``).
  Verilator refuses ``env_reset`` out of line (``BLKANDNBLK``), because the
  sample process also writes ``trig_valid``.
* ``top_smoke``, ``top_registers``, ``top_reset_mid_traffic`` and
  ``top_ties`` ran on the IQ models before and after the change with the
  same seeds and plusargs. Their logs were the same line for line (records,
  frames, cycles, statuses), and so were the counts of all 2,075 coverage
  points but 21 to 25 in the register file's sequence block, whose
  combinational lines are now evaluated more often (see the known issues).
* The ten ADC tests of the CI list ran on the ADC models before and after
  the change with the same seeds. They pass on both and reach the same
  cover points, but their stimulus is not the same: ``adc_smoke`` took
  10,687 cycles against 10,675 before, and each of the other nine differs
  in its cycles and in its records' LLRs. The environment's tasks, now out
  of line, draw most of the ADC tests' random settings, which points at the
  order of the random draws, but the cause was not found (see the known
  issues). The simulator runs the testbench as before.

Exclusions
----------

``dv/coverage.vlt`` holds every exclusion, each with its reason. The
testbenches and the behavioural macro models in ``rtl/macros`` are left out,
because they are never synthesized.

Left out of the run
-------------------

``dv/tests/no_verilator.list`` names the testbenches and tests that Verilator
does not run, each with its reason, and the run prints them. It is empty:
every unit testbench builds in Verilator. Two of them need a waiver of their
own, given in ``LIST_coverage.f`` beside their file lists:

* The ingress testbench forces the word counter near its wrap, which
  Verilator reports as a second driver of those registers (``MULTIDRIVEN``).
* The expander testbench drives its reset from two processes, reported the
  same way.

Tests that fail in Verilator only are listed with their reason in
``dv/tests/known_failing_verilator.list``. They are counted as failed and
their data are not merged, but they do not fail the run.

Directed tests of the ADC build
-------------------------------

The ADC top-level tests are checked against the block model on every record,
frame and counter. The tests below also hold one rule each to values worked
out from the specification, for cases that the other tests leave to the model
alone or do not reach. Their stimulus is described with the ADC testbench.

=======================  =========================================================================
test                     rule
=======================  =========================================================================
``adc_ready_writes``     trigger ready falls only in the cycle a swap request takes effect
``adc_restart_order``    a restart points both grant pointers at feedline 3 (shots, grant cycles)
``adc_stray_count``      only lead entries count as stray, and NORMAL leads and restarts zero it
``adc_drain_busy``       not drained while OVERRUN records are still to reach the lanes
``adc_restart_swap``     a restart clears the highest round and the pending far entries
``adc_pending_writes``   refused shadow writes change neither bank nor the PARAM staging words
``adc_merge_flood``      no record is lost in the merge when OVERRUN records flood one lane
``adc_merge_frames``     OVERRUN records held back for the merge still complete their rounds
``adc_swap_old_bank``    a trigger accepted before a swap takes effect keeps its bank past R_swap
=======================  =========================================================================

Cover points
------------

The cover points are covergroups bound into the design by ``bind``. The
points that both builds have, with their binds, are in
``dv/tb/tb_cover_units.sv``, and each build's own points are in
``dv/tb/tb_cover.sv`` (IQ) and ``dv/tb_adc/tb_adc_cover.sv`` (ADC). They are
compiled only into the coverage models of the two top-level testbenches
(``tb_coverage.f`` and ``tb_adc_coverage.f`` beside their file lists). Verilator's ``get_coverage()`` returns 0, so the run counts every bin
from the coverage data and lists them in ``build/coverage/cover.txt``. Each
bin must be reached in each build that has it.

=========================  ======  ==================================================================
point                      builds  reached when
=========================  ======  ==================================================================
record status              both    a feedback record carries each status (OVERRUN in the ADC build
                                   only)
start lane and gap         ADC     a window starts at each lane of the sample word, 0 to 3 samples
                                   after the previous window of its feedline ends (16 pairs)
``D``                      ADC     a window starts with ``D`` of 4, and of 64
``B`` times ``D``          ADC     a window of 240 samples starts, and one of 4,800
``K``                      ADC     a window ends whose bank has a kernel of 1 tap, and of 256
tones per feedline         ADC     a trigger is accepted with one tone in its mask, and with eight
states                     both    a record is classified with a 2-state set, and with a 3-state set
likelihood tie             both    the clamped difference of the bit likelihoods is exactly 0 for a
                                   classified record
boxplus with an erasure    both    a check entry is combined where exactly one of the current and
                                   the previous measurement is erased (both ways)
DEPTH drop                 both    the round queue drops a round by the DEPTH rule with ``DEPTH``
                                   1, and with 16
queue-full drop            both    the round queue drops a round because it is one short of full
gap frame                  both    the emitter takes a job with a gap range
final-round frame          both    the emitter takes a final round's frame
swap mid-round             both    a swap request is accepted while the tagger holds a round
resynchronisation          both    the tagger resynchronises
trigger ready held low     ADC     a trigger waits with ready low for 4 cycles while enabled
output held                both    ``m_axis_det`` is held by the decoder in a cycle in which a
                                   point (IQ) or trigger (ADC) is accepted
reset in traffic           both    reset falls the cycle after a point, trigger or frame beat was
                                   offered
access after reset         both    a register access is offered at the first clock edge after
                                   the reset is released
SLVERR cause               both    an access is refused for each cause: unlisted address (read and
                                   write), strobe, read-only, ``TIMEOUT`` of 0, ``DEPTH`` out of
                                   range, parameter state 3, ``MOMENT_SELECT`` value, static write
                                   while not drained, parameter access while a swap is pending,
                                   swap while pending, clear while that clear runs, histogram
                                   setting or ``MOMENT_SELECT`` while not frozen, histogram read
                                   while not frozen, capture read while running, channel-map
                                   collision, ``ENABLE`` without a dense map, ``RESTART`` while
                                   not drained, and in the ADC build an ADC register value
=========================  ======  ==================================================================

The SLVERR cause is the first of the specification's checks that refuses the
access, taken from the register file's check cycle. A ``TIMEOUT`` of 0 also
fails the ADC build's ``TIMEOUT`` rule, and is decoded as a ``TIMEOUT`` of 0,
because the shared value checks come before the ADC range rules. The tie is
read at the LLR unit's clamp stage, five cycles after its input, which the
point's bind assumes.

In the coverage models every instance of a bound covergroup reads the
signals of one instance. The units with several instances in the ADC build
(lanes, feedback ports, feedlines) therefore pass their values to
``sample()``, and the counts of all instances are summed.

Results
-------

``make coverage JOBS=3`` ran over the whole test list (138 lines, 43 unit and
95 top-level) on the release RTL, testbenches and model, with every bench
built from scratch. All 138 tests pass, so the data of every line are
merged, and ``dv/tests/known_failing_verilator.list`` is empty. Every cover
point of both builds is reached: 40 of 40 in the IQ build and 75 of 75 in
the ADC build. Nothing is excluded beyond ``dv/coverage.vlt``.

========================  ===================  ===================  =====================
scope                     lines                branches             make target
========================  ===================  ===================  =====================
IQ build                  99.2% (1,438/1,449)  98.3% (714/726)      ``make coverage``
ADC build                 99.4% (1,873/1,884)  98.7% (938/950)      ``make coverage``
whole ``rtl/``            99.4% (1,877/1,888)  98.7% (946/958)      ``make coverage``
========================  ===================  ===================  =====================

The run took 86 minutes, 2,363 s of wall time for its builds and 2,788 s for
its runs, on 3 jobs. Three benches are built at a time, each with three
compile jobs. Other jobs shared the 8 cores. The one-minute load average
was 14 to 25 during the builds and 10 to 31 during the runs, against 0.2 when
the run started. The builds took 4,712 CPU s (user and system), 571 in
Verilator's step and 4,141 in the compiles. Of these the ADC bench took 191
and 796, the swap testbench of the ADC build 193 and 612, and the detector
assembler's unit testbench 16 and 525. The runs took 4,591 CPU s: 1,298 for
the 54 IQ top-level tests, 3,052 for the 41 ADC ones and 241 for the 43 unit
tests. The longest was ``adc_random_stress_4`` with 327 CPU s.

The earlier full run, over 133 lines on the RTL before the round buffer's
owner rule, gave the same percentages. The RTL has 9 more lines and 14 more
branches since, and in each scope this run misses as many points as that one
did, 11 lines and 12 branches (1,429 of 1,440 lines and 700 of 712 branches
in the IQ build then). ``adc_out_of_step`` failed there on a fault of its
testbench, fixed since (see the known issues).

An earlier run on the RTL before the version register, ``OUT_OF_STEP``, the
round buffer's sizing and the row product reached 39 of the IQ build's 40
cover points and 64 of the ADC build's 75. The tests added since for the
points it missed are ``top_queue_full`` (the IQ build's queue-full drop),
``adc_refusals`` (eight SLVERR causes in the ADC build), and
``adc_kernel_256``, ``adc_depth_16`` and ``adc_swap_mid_round``. The decode
now takes a ``TIMEOUT`` of 0 (which ``adc_registers`` already wrote) as such
rather than as an ADC register value. In that run the ADC build's bind of the
swap mid-round point read the tagger's held flag by a name that the ADC top
does not declare. The bind made it an implicit net that nothing drives, so no
test could reach the point. The bind now reads the flag in the core, as the
IQ build's bind does.

Build and run times
~~~~~~~~~~~~~~~~~~~

Each testbench is compiled at the level that costs the least build and run
time together. We measured the CI list at ``-O0`` (``make coverage-ci
COV_OPT=-O0``) and at ``-O1`` (``make coverage-ci COV_OPT=-O1``, stopped
after six unit benches had compiled, then ``make coverage COV_OPT=-O1
COV_TESTS=...`` on 43 tests, those of the long-running benches and of the
kernel filter), all with
``JOBS=2 NPROC=2 COV_BUILD_JOBS=2``, on 8 cores that other jobs shared.
Verilator's own step does not depend on the level, so it was measured once,
in the ``-O0`` run, and the ``-O1`` runs reused its output. Build is that
step plus the compile, in CPU s (user and system) from each bench's
``times``, and runs are the tests' own CPU s.

=====================  =====  ==========  =========  ==========  =========  =====
testbenches            tests  -O0 build   -O0 runs   -O1 build   -O1 runs   level
=====================  =====  ==========  =========  ==========  =========  =====
IQ top                 9      180         417        202         157        -O1
ADC top                16     769         507 (5)    1,011       749        -O1
four long-running      17     365         1,257      439         236        -O1
other 13 unit          23     1,260       131        (six only)  (one)      -O0
two swap               2      721         36         (IQ only)   \-         -O0
=====================  =====  ==========  =========  ==========  =========  =====

The four long-running unit benches are those of the feedline, the NCO mixer,
the sample ingress and the statistics. The load average was 8 to 27 during
the ``-O0`` builds and 16 to 24 during its runs, 15 to 24 during the ``-O1``
builds and 9 to 16 during its runs. A
higher load raises the CPU time of a step, so the ``-O0`` figures are, if
anything, too high. The ``-O0`` run was stopped after 5 of the 16 ADC tests,
so its ADC runs are those five (``adc_smoke``, ``adc_registers``,
``adc_resync``, ``adc_same_end``, ``adc_stuck_trigger``), which took 90 CPU
s at ``-O1``. The first figure of the other unit benches holds the one
compile of Verilator's runtime.

* At ``-O1`` the tests run 2.2 to 2.8 times faster in the IQ top bench, 4.8
  to 6.2 times in the ADC top bench and 3.4 to 9.7 times in the unit benches
  run at both levels. The compile of the benches at ``-O1`` takes 13% to 45%
  more.
* Of the other unit benches, six were compiled at ``-O1``: 544 CPU s against
  393 at ``-O0`` for the same six (wrappers, lane, both taggers, the ADC
  assembler and the kernel filter). Their runs at ``-O0`` take 131 CPU s in
  all, so ``-O1`` cannot win them back as a class. Only the lane bench
  compiled as fast at ``-O1`` (79 against 83 CPU s), and its one test takes
  3 CPU s, so it stays at ``-O0`` with the others. The IQ swap testbench
  compiled in 71 CPU s at ``-O1`` against 63. The ADC swap testbench, which holds the whole
  ADC top for one test of 34 CPU s, was not compiled at ``-O1`` in this
  round, and the clean-clone run below took 822 CPU s for it at ``-O1``
  against 650 now at ``-O0``.
* ``-O2`` was measured on the IQ top and feedline benches only (``make
  coverage COV_OPT=-O2 COV_TESTS=...``, load 9 to 10). Their tests ran 12%
  and 8% faster than at ``-O1``, but the compile took 19% and 23% more, so
  build and run came to 377 and 436 CPU s against 359 and 415 at ``-O1``,
  though at about half the load.
* Each of the 33 tests run at ``-O0`` and ``-O1``, and each of the 22 run at
  ``-O1`` and ``-O2``, wrote the same coverage data, point for point and
  count for count. The 65 runs at the chosen levels (the ``-O0`` benches from
  ``make coverage-ci COV_OPT=-O0``, the ``-O1`` benches from ``make coverage
  COV_OPT=-O1``), summed up again with ``--report``, pass and give the
  figures of the clean-clone run of ``.ci/run`` below: 99.1% of lines and 97.9% of branches
  in the IQ build, 99.3% and 98.4% in the ADC build and in the whole of
  ``rtl/``, and every cover point (40 and 75).
* Summed over the benches at their chosen levels, the CI list takes about
  4,940 CPU s (3,630 of builds, 1,310 of runs, with the merge and the SciPy
  checks not counted). These are sums of the figures above, not one run.

Before the levels were set per testbench, we ran ``make coverage-ci JOBS=2
NPROC=2 COV_BUILD_JOBS=2`` once from a clean clone, all at ``-O1``, on a
machine of 8 cores that other jobs shared. It took 4,613 CPU s (make and its
children, user and system) and 2,716 s wall, on the CI list before seven of
its present tests (``top_queue_full`` and six ADC tests, which now take 372
CPU s at ``-O1``). The load average is given with each step, because the
wall times depend on it far more than the CPU times do. Two benches are built
at a time, each with two compile jobs.

==============================  ============  ========  ========  ========
step                            C++           CPU s     wall s    load
==============================  ============  ========  ========  ========
IQ bench, Verilator's step      21 MB, 93     12        16        21
IQ bench, compile, 2 jobs       files         149       148       19
ADC bench, Verilator's step     181 MB, 340   139       144       20
ADC bench, compile, 2 jobs      files         657       347       11
19 unit benches, both steps                   3,034               20 to 28
58 test runs, 2 jobs                          613       338       7 to 12
==============================  ============  ========  ========  ========

The runs took 114 CPU s for the 8 IQ top-level tests, 290 for the 10 ADC ones
and 209 for the 40 unit tests. Of the unit benches, the swap testbench of the
ADC build, which holds the whole ADC top, took 822 CPU s, the ADC register
file's 405, the detector assembler's 260 and the IQ register file's 249. The
other fifteen took 5 to 222 CPU s each.

Before the shared tasks were kept out of line, the build step of ``make
coverage`` (``run_coverage.sh --build-tops``, one compile job) took 733 CPU s
in Verilator's step for the IQ bench (963 s wall, load 16, 57 MB of C++ in
119 files) and 512 CPU s in its compile (1,068 s wall, load 31). For the ADC
bench Verilator's step took 960 CPU s (966 s wall, load 8, 215 MB of C++ in
366 files). Its compile time was overwritten before it was read, and an
earlier full run had measured about 880 CPU s. Four IQ tests run on both IQ
models with the same seeds (``top_smoke``, ``top_registers``,
``top_reset_mid_traffic``, ``top_ties``) took 22.7 to 24.7 CPU s each before
(load about 28) and 10.4 to 11.3 after (load about 10). Run again before the
change at a load of about 12, ``top_smoke`` and ``top_ties`` took 21.0 and
20.7 CPU s. The ten ADC tests of the list took 478 CPU s before and 290
after (loads 7 and 8 to 12). The copied tasks had left 7,700 delayed
assignments to the AXI4-Lite request in the IQ model, each with a flag that
the NBA region tests, but we did not profile the runs.

We measured where the build time goes:

* Verilator's own step now follows the RTL. For the ADC bench it takes
  about as long as for the swap testbench of the ADC build (139 against 157
  CPU s), and its compile likewise (657 against 665). The ADC design is built
  twice in the list, once in each of these benches.
* The test sequence is still one coroutine, of 6.9 MB of C++ in the IQ
  bench and 10 MB in the ADC bench, because the test tasks are copied into
  ``run_test``. It is compiled without optimization, as the slow files are.
* The detector assembler's unit testbench copies its phase task into about
  50 calls, so its sequence is 455,000 lines of C++ in 59 coroutines, of
  485,000 in the bench. Its tasks drive the DUT's inputs with blocking assignments,
  so they were not taken out of line (see the testbench notes' rule).
* Split output does not shorten Verilator's step, but the compile then runs
  on every job given.
* Earlier, on the IQ bench with its copied tasks, we built the same C++ at
  both levels, with one job and the test sequence unoptimized in both. Its
  compile took 349 CPU s at ``-O0`` (load 14) and about 470 at ``-O1`` (load
  17). ``top_smoke`` then ran in 58.7 CPU s at ``-O0`` and 24.4 at ``-O1``,
  and ``top_registers`` in 58.5 and 21.5.
* A hierarchical Verilator step for the repeated feedline, lane and tone was
  not tried.

``make coverage-ci``
~~~~~~~~~~~~~~~~~~~~

``make coverage`` runs the whole of ``dv/tests/tests.list``. ``make
coverage-ci`` runs the tests of ``dv/tests/coverage_ci.list`` with the
thresholds of the full run. CI runs it as the last step of ``.ci/run``, so
that its failure hides no result of the other steps. ``.ci/run`` prints its
own CPU time, children included, at its end. The list holds every unit test
and the top-level tests that were chosen from the full run so that together
they reach both 90% figures of each build and every cover point that the
whole list reached, with the tests added since for the points that run
missed (``top_queue_full``, ``adc_refusals``, ``adc_kernel_256``,
``adc_depth_16`` and ``adc_swap_mid_round``). ``adc_zero_gap`` and
``adc_accuracy_2`` are in it for the likelihood tie of the ADC build, which
each reaches once in the full run. It also holds the directed IQ tests of the
drain, restart, swap effect and counter timing rules (``top_disable_stream``,
``top_drain_status``, ``top_restart_oor``, ``top_restart_output``,
``top_swap_effect``, ``top_counter_statuses`` and
``top_stat_skipped_timing``), each about as short as ``top_smoke``, and the
directed tests of the ADC build (see above). It shares its benches with
``make coverage`` (``COV_BENCH_DIR``).

The clean-clone run of ``make coverage-ci`` above passed all its 58 tests.
It reached 99.1% of lines and 97.9% of branches in the IQ build, 99.3% and
98.4% in the ADC build, and 99.3% and 98.4% in the whole of ``rtl/``. It
failed on its cover points, because the tests for the 12 points that the
earlier full run missed had not landed. The ADC build also missed the
likelihood tie and the access after reset, which the list reached when it
was chosen. The ADC model from before the tasks were out of line, run on
the same ten ADC tests and seeds, misses the same two, so the tasks out of
line are not the cause.

On the present tree, with the benches of the full run, ``make coverage-ci
JOBS=6`` passed all its tests and reached the figures below, and every cover
point but the ADC build's likelihood tie, for which ``adc_zero_gap`` and
``adc_accuracy_2`` were then added to the list. Their data in the full run
reach it.

========================  ===================  ===================  =====================
scope                     lines                branches             make target
========================  ===================  ===================  =====================
IQ build                  99.1% (1,427/1,440)  97.9% (697/712)      ``make coverage-ci``
ADC build                 99.3% (1,862/1,875)  98.4% (921/936)      ``make coverage-ci``
whole ``rtl/``            99.3% (1,866/1,879)  98.4% (929/944)      ``make coverage-ci``
========================  ===================  ===================  =====================

A clean-clone run of ``.ci/run`` with an empty HOME on the final tree, with
81 coverage tests and the per-bench levels, passed every step in 39 minutes
and reported 9,335 CPU s. Its ``make coverage-ci`` passed all 81 tests,
built its benches in 505 s and ran them in 153 s on 8 jobs (1,102 CPU s of
runs), reached every cover point, and gave 99.1% of lines and 98.0% of
branches in the IQ build, and 99.3% and 98.4% in the ADC build and in the
whole of ``rtl/``.

An earlier clean-clone run, on the release tree with
its 65 coverage tests, passed every step in 42 minutes on 8 shared cores and
reported 10,118 CPU s in total. Its ``make coverage-ci`` passed all 65
tests, built its benches in 588 s and ran them in 160 s on 8 jobs (980 CPU s
of runs), and reached every cover point of both builds and these figures:

========================  ===================  ===================  =====================
scope                     lines                branches             make target
========================  ===================  ===================  =====================
IQ build                  99.1% (1,436/1,449)  97.9% (711/726)      ``make coverage-ci``
ADC build                 99.3% (1,871/1,884)  98.4% (935/950)      ``make coverage-ci``
whole ``rtl/``            99.3% (1,875/1,888)  98.4% (943/958)      ``make coverage-ci``
========================  ===================  ===================  =====================

The CPU total is at the budget of about 10,000 CPU s that lets a two-core
machine finish within its 120 minutes. Other jobs loaded the machine
during part of the run, which raises the CPU time of each step, and the
steps were not timed one by one.

Three unit tests (``lane``, ``regfile_adc`` and ``regfile_adc_2``) once
failed in Verilator only. Their testbenches had marked values they do not
know with X, which Verilator reads as 0. With explicit flags in place of the
marker, the three pass in Verilator as in the simulator, and their data are
in the figures of the full run above.

Runs outside CI
---------------

Two targets are too long for CI. ``make accuracy-adc`` checks the ADC
build's LLRs against the double-precision model at the requirements' size,
and ``make sweep`` runs the eight random top-level settings of both builds
over many seeds, in the simulator and in Verilator, whose random streams
differ (testbench notes, Seed sweep). On the release tree they gave:

==============================  ====================  =====  ========  ==============================================
run                             seeds                 runs   failures  make target
==============================  ====================  =====  ========  ==============================================
ADC accuracy, 2 and 3 states    1 and 2               4      0         ``make accuracy-adc JOBS=2``
sweep, simulator                1 to 20               160    0         ``make sweep SWEEP_SIMULATORS=sim JOBS=2``
sweep, Verilator                1 to 3, 35 to 40      72     0         ``make sweep SWEEP_SIMULATORS=verilator``
==============================  ====================  =====  ========  ==============================================

The accuracy runs found no miss, with a worst error of 0.540 LSB (the table
of the ADC testbench notes, Accuracy at the requirements' size). The
simulator half ran in parts of ten and five seeds (``SWEEP_FIRST``,
``SWEEP_SEEDS``), so that every setting had the same seeds when the run was
stopped, and the Verilator half one seed at a time on one job. The
simulator's seeds 21 to 40 and Verilator's seeds 4 to 34 were not run on the
release tree. The runs on earlier trees and their failures are listed in
the known issues (Weaknesses).

Every run below shared a machine of 8 cores with other jobs, at a load of
12 to 24:

* ``make accuracy-adc JOBS=2`` took 253 s of wall time and 419 CPU s.
* Seeds 1 to 10 of the simulator half took 4,545 s on two jobs and
  6,064 CPU s, seeds 11 to 15 1,234 s (3,135 CPU s) and seeds 16 to 20
  1,144 s (2,654 CPU s). A run of the IQ build took 7 to 47 s, and one of
  the ADC build 18 to 387 s.
* The Verilator benches were built with one job: the IQ bench in 596 s
  (232 CPU s) and the ADC bench in 2,955 s (977 CPU s, of which Verilator's
  own step took 195).
* Seed 1 of the Verilator half took 1,541 s on one job, of which the eight
  runs took 1,534 s and 838 CPU s. A run of the IQ build took 30 to 42 s,
  and one of the ADC build 93 to 449 s (the stress setting). Seeds 2 and 3
  took 1,032 s and 1,020 s.

At these rates the whole of both halves over 40 seeds takes about 3 to 5 hours
for the simulator on two jobs and 11 to 17 hours for Verilator on one.

Formal proofs
-------------

``make formal`` runs SymbiYosys on small harness modules in ``dv/formal``.
Each harness instantiates the RTL units unchanged, drives their inputs freely
under the rules of the specification, and checks its properties as immediate
assertions, because the proof front end takes no other form. Every proved
rule is also written as a concurrent assertion in the RTL, which runs in every
simulation, except where the table of assertions below says otherwise. Each
harness also carries cover statements for the cases its properties are
about, run as cover tasks of their own.

A task passes only when SymbiYosys ends in PASS, so a failed, undecided or
unfinished proof and an unreached cover fail ``make formal``. Each task is
stopped after ``FORMAL_TIMEOUT`` seconds (900). Proofs too slow for CI are in
``make formal-long``, which is not run in CI.

Round queue and frame emitter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness ``zq_queue_harness`` holds the round queue and the frame emitter
of the IQ build's configuration, with an output FIFO of 8 beats, 2 checks, 0 to
2 data entries and ``DEPTH`` from 1 to 3. The handover is free: a round token
or a skip of 1 to 4 rounds in any cycle, rounds numbered from 0 after reset,
each final or not. The slot and arrival count of a token are 0, because only
the round buffer reads them. The round buffer is left out. Its head flag and
read data are free inputs. A model of the output FIFO takes the beats and pops
them when the decoder is ready, and returns the credit in the same cycle.

Rounds take 21 cycles from their handover to the head of the queue, so a
bounded proof sees the first rounds leave from about cycle 22. The waiting
delay is a package constant, not a field of the configuration, so it is not
scaled down. Round order and drops are therefore proved by k-induction (task
``order``) with these invariants, each between neighbouring tokens:

* The delay line holds exactly the tokens handed over in the last 20 cycles.
  Each stage keeps the next round to hand over as it was when the stage was
  written, and each valid token starts at that round.
* The head token starts at the next round to emit. The second register, the
  first FIFO entry and every later FIFO entry start at the round after the
  end of the token before them. The end of the queue is the next round to
  hand over as it was 20 cycles ago.
* The FIFO's pointers, count and flags agree, the queue holds at most 31
  tokens, and its token and round counts equal the harness's own counts.
* A pending gap ends just before the next round to emit, starts where the
  last frame left off, and counts the rounds dropped or skipped into it,
  saturating at 65,535.

Two checks against the newest round handed over (no job names a round that
has not been handed over) need the rounds in flight summed over the queue,
which the solvers did not finish within ten minutes. They are proved to 27
cycles only (task ``order_reach``).

Swap
~~~~

The harness ``zq_swap_harness`` holds the epoch controller with a user of the
banks that takes a bank for a record (IQ build) or a trigger (ADC build) by
the rule of the package functions that the tagger and the trigger selection
call. A record holds its bank for the cycle after it takes it (IQ build). A
trigger holds it for 1 to 6 cycles (ADC build), which stands for its window,
its alignment and its records' way to the lane, 1,240 cycles at most in the
chip. The request, restart, window base ``h``, highest round and record rounds
are free.

Round buffer
~~~~~~~~~~~~

The harness ``zq_round_buffer_harness`` holds the round buffer of the ADC
build, unchanged, at 4 slots of 8 frame positions (2 words), with the tagger
holding 1 round, so that records are kept up to 2 rounds past the newest
handover. The round, generation and count fields keep their package widths.
A model of the tagger and the queue drives the buffer's inputs:

* Tokens cover the rounds in order. A round token takes the next slot, which
  must be free or leaving in that cycle, and carries the current generation
  and a free arrival count and mask. A skip names a free range of 1 to 2^15
  rounds from the next round, keeps the slot and starts the next generation.
* The oldest round handed over leaves, at any time from the cycle in which
  the buffer owns its slot. A skip leaves once every round handed over before
  it has left, at any time from the cycle after its handover, and up to 2
  skips wait at once. The next round to emit is the one after the last round
  that left, or after the last round of the skip range that left, as in the
  round queue. Nothing limits the rounds in flight, so two waiting skips can
  put 2^16 or more rounds between the next round to emit and the end of the
  newest handover.
* A record is free in round, generation, slot and position within the
  configured sizes, but one of the current generation belongs to a round that
  is handed over and has not left, to the last round that left its slot, or
  to one of the next 2 rounds at the slot it will take while that slot is
  free. Each position of a round is filled once.
* A restart comes only with no record or handover on its way.

Each of these rules is also a concurrent assertion. The tagger's handover
checks the order and slots of its tokens and the arrival count of each
mask. The round buffer checks the field widths, the generations of tokens,
free slots at a handover, owned slots at a leave and an idle buffer at a
restart (``a_record_fields``, ``a_close_fields``, ``a_token_generation``,
``a_claim_free``, ``a_leave_owned`` and ``a_restart_idle``), and
``a_arrival_once`` finds a position of an owned slot filled twice. The record rules are
asserted in the core (``a_record_ahead`` and ``a_record_behind``), because
the testbench of the assembler alone sends records that no tagger would.
The round queue checks that rounds leave in order (``a_head_in_order``).

The harness keeps one arrival bit per slot and position, set when the buffer
writes the position and cleared when the slot's round leaves, at a restart,
or at a skip while the slot has no owner. Rounds, slots and arrivals are
compared with the buffer's own registers. It also counts the rounds in
flight without wrapping, for a cover point.

Both round buffer harnesses include one file, ``zq_round_buffer_model.svh``,
which holds what they share: the reset, the model of the tagger and the
queue (slots, owner rounds and masks, waiting skips and the next round to
emit), the count of rounds in flight, the positions already sent, the input
rules common to both builds and the check of mask reads. Each harness adds
the fields of its own build (generations, counts and left rounds in the ADC
build, the age of each handover in the IQ build), its record rules and its
properties. On the shared file every round buffer task of ``make formal``
passed again, each cover task with every cover point reached. Those tasks
were run one by one with ``sby``, two at a time, so the times in the proof
list are still those of the earlier runs. The round buffer tasks of ``make
formal-long`` were run the same way and passed, except that
``arrivals_long`` was stopped at the target's limit of 900 s while
``abandoned_long`` ran beside it on a machine loaded by other jobs. Run
alone, it passed in 747 s.

The slot properties (task ``slots``) are proved unbounded by abc pdr. They
include the rule that a record of the round that owns its slot, or of the
round handed over to the slot in the record's check cycle, is written unless
that round leaves in the check cycle. The owner round of a written record and
the rule for writes into free slots (task ``writes``), the arrivals and the
abandoned records are bounded to 12 cycles in ``make formal`` and 13 in
``make formal-long``, because abc pdr did not finish them (see the known
issues, section "Sign-off"). A slot can take its third round from
cycle 7 on, and by cycle 11 three of the four slots can have done so. The
solver's time grows about threefold with each further cycle. The entry RAM
feeds no property and is removed before the solver sees the model, so
abstracting the data words would not make the proof deeper. The cover task
reaches a round leaving its slot, a skip range leaving ahead of a round
handed over, a record discarded for an older generation and one discarded as
a late record of a round that has left, a slot taken by its third round, all
four slots owned, abandoned records counted at a skip, the head flag raised
for a round with arrivals, and a record of a round handed over written
although the buffer's kept range calls it stale, with 2^16 or more rounds in
flight, within 12 cycles. An unreached cover point fails the task. The cover
task took 6 s in ``make formal``.

Round buffer of the IQ build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness ``zq_round_buffer_iq_harness`` holds the round buffer of the IQ
build, unchanged, at the same size. The harness keeps the round of each slot
itself, in the model it shares with the ADC harness. Its rules:

* A round token takes the next slot, which must be free or leaving in that
  cycle, with an arrival mask that holds every position already filled for
  the round. A skip covers from the 2 rounds that the tagger can hold up to
  2^15 rounds and keeps the slot.
* Records of a round arrive until 2 cycles after its handover, and the queue
  takes the round from 4 cycles after it, in place of 19 and 21 cycles in the
  chip. By then the records have filled exactly the positions of the mask,
  each once.
* A record belongs to a round handed over (within those 2 cycles), to one of
  the next 2 rounds at the slot it will take while that slot is free, or to a
  round abandoned by a skip, at the slot it would have taken, also after
  later skips. Records of abandoned rounds come before any record of a later
  round, one that a later skip abandoned included, and never land on the
  slot of a round handed over before the skip. The harness follows the two
  latest skips since such a record.
* Rounds and skips leave as in the ADC harness, and the next round to emit
  follows them in the same way. Nothing limits the rounds in flight.
* A restart comes only with no record or handover on its way.

The slot rules are asserted in the round buffer (``a_record_slot``,
``a_mask_slot``, ``a_leave_queued`` and ``a_start_count``) and the token
order in the tagger's handover. There a record of an abandoned round is told
by its time, not its number: it reaches its round's slot within one lane
latency of the skip that abandoned the round. Skips that add up to a
multiple of 2^16 rounds bring the number back at the same slot, and a new
round of that number then comes after the window. Like the ADC harness, it keeps arrival bits,
set here only by records of the slot's own round, and counts the rounds in
flight.

The slot, record and mask properties (task ``iq``) are proved unbounded by
abc pdr. That a kept record is written and that a waiting head round has
all its records (task ``iq_kept``) are bounded to 7 cycles in ``make
formal`` and 8 in ``make formal-long``, because abc pdr did not finish them.
The first round can leave in cycle 5. Both tasks hold with any number of
rounds in flight. The cover task ``iq_cover`` reaches a round leaving with
arrivals, a waiting head round with arrivals, a discarded record (one of an
abandoned round after its skip range left), a skip range leaving ahead of a
round handed over, a record of an abandoned round written into the slot of a
later round, a record of a round abandoned by one skip written after the
next, and a record of a round handed over written although the buffer's
kept range calls it stale, with 2^16 or more rounds in flight, within 5
cycles. It took 1 s in ``make formal``.

Proof list
~~~~~~~~~~

The times are wall-clock times of ``make formal`` on the shared build
machine, one task at a time. The time of ``frame_pdr`` was measured by running
that task alone with ``sby``, as ``make formal-long`` does. The round buffer's
tasks of ``make formal-long`` were timed by that target with
``FORMAL_LONG_PROOFS`` cut to them.

.. list-table::
   :header-rows: 1
   :widths: 40 16 14 14 16

   * - Property
     - Task
     - Depth
     - Engine
     - Result
   * - Every round leaves once and in order, as a frame or inside a gap range
       that starts at the next round. The gap range counts its rounds,
       saturating at 65,535. Only the oldest round is dropped, never in the
       cycle it is taken, and only while more than ``DEPTH`` rounds wait with
       the head waiting, or 31 tokens wait.
     - ``zq_queue.sby`` ``order``
     - unbounded (k-induction, 1 step)
     - smtbmc bitwuzla
     - pass, 98 s
   * - No job, frame or drop names a round that has not been handed over.
     - ``zq_queue.sby`` ``order_reach``
     - 27 cycles
     - abc bmc3
     - pass, 13 s
   * - Every job has a gap or a frame, and waits at most 2 cycles for the
       emitter once offered. A waiting round at the head leaves within
       ``O + 12`` cycles (20) while the decoder is ready. The output FIFO
       never overflows. A frame reads its slices in order from its first, and
       every slice marks exactly the positions below ``CHECK_COUNT`` as
       checks, so each check appears once per frame.
     - ``zq_queue.sby`` ``frame``, and ``frame_pdr`` in ``make formal-long``
     - 43 cycles, and unbounded
     - abc bmc3, and abc pdr
     - pass, 16 s, and pass, 561 s
   * - While a swap is pending, the bank of a record is a function of its
       round: the old bank below ``R_swap``, the new one at or above it. No
       swap-late record reads a bank. With no swap pending the shadow bank is
       not in use, and firmware never meets a bank in use. The round
       condition is kept once it holds, and the swap completes in ``X`` or
       ``X + 1``.
     - ``zq_swap.sby`` ``iq``
     - unbounded (k-induction, 4 steps)
     - smtbmc yices
     - pass, under 1 s
   * - The same properties, with the swap completing within ``X + 6`` for
       triggers that hold their bank 6 cycles at most.
     - ``zq_swap.sby`` ``adc``
     - unbounded (k-induction, 4 steps)
     - smtbmc yices
     - pass, under 1 s
   * - A round token takes a free slot, and the slot keeps that round, its
       generation and its arrival count until the round leaves. A read of
       the slot's arrival mask in that time returns the mask handed over with
       the round. Every record that fills a frame position is written or
       discarded two cycles after it arrives, never both, and a written
       record goes to its own position in its own slot, which, if owned, has
       the record's generation. A record of the round that owns its slot, or
       of the round handed over to it in the record's check cycle, is
       written unless that round leaves in the check cycle.
       (``zq_round_buffer.sby``, task ``slots``)
     - ADC build, 4 slots of 2 words, any number of rounds in flight
     - unbounded
     - abc pdr
     - pass, 72 s
   * - The owner of a slot that a record is written into is the record's
       round, or the slot has no owner and the record belongs to the next
       round to take it. (``zq_round_buffer.sby``, task ``writes``, and
       ``writes_long`` in ``make formal-long``)
     - as above
     - 12 cycles, and 13
     - smtbmc bitwuzla
     - pass, 54 s, and pass, 113 s
   * - Each arrival bit is set once, every slot count equals its arrival
       bits, so it is cleared when its round leaves, and the head flag is
       raised exactly when the head slot, owned a cycle earlier, held as many
       arrivals as its round's arrival count. (``zq_round_buffer.sby``, task
       ``arrivals``, and ``arrivals_long`` in ``make formal-long``)
     - as above
     - 12 cycles, and 13
     - smtbmc bitwuzla
     - pass, 255 s, and pass, 792 s
   * - The records counted as abandoned at a skip are the arrivals held in
       slots without an owner, and none are counted otherwise.
       (``zq_round_buffer.sby``, task ``abandoned``, and ``abandoned_long``
       in ``make formal-long``)
     - as above
     - 12 cycles, and 13
     - smtbmc bitwuzla
     - pass, 115 s, and pass, 358 s
   * - In the IQ build, every record that fills a frame position is written
       or discarded one cycle after it arrives, never both, and a written
       record goes to its own position in its own slot. A record of a round
       that is handed over or still held by the tagger finds its position not
       yet filled. A slot whose round is handed over takes no record of
       another round, except one of an abandoned round on a position its
       round has not filled. A read of a slot's arrival mask returns the mask
       handed over with its round, and the head flag is raised for a waiting
       head round. (``zq_round_buffer.sby``, task ``iq``)
     - IQ build, 4 slots of 2 words, any number of rounds in flight
     - unbounded
     - abc pdr
     - pass, 12 s
   * - In the IQ build, a record of a round that is handed over or still held
       by the tagger is written, and a waiting head round has arrivals at
       exactly the positions of its mask. (``zq_round_buffer.sby``, task
       ``iq_kept``, and ``iq_kept_long`` in ``make formal-long``)
     - as above
     - 7 cycles, and 8
     - abc bmc3
     - pass, 2 s, and pass, 3 s

The bound of the specification (Detector frames, Round buffer) for a round
behind others, ``31 + DEPTH * (O + 12)`` cycles, follows from the head bound,
the one-cycle departure of skips and drops, and the drop rule, but is not
proved as one property.

Covers
~~~~~~

Each cover task runs SymbiYosys's cover mode on the same harness and
assumptions as the proofs, the queue's to 96 cycles (95 s) and the swap's to
24 cycles (under 1 s each). All covers below were reached, in the step given. The
queue is first full at step 52, and its FIFO has wrapped twice at step 85.
``make formal`` took 765 s in all, while the build machine was shared with
other jobs (a load of 11 to 15 on its 8 cores). An earlier run of the target on
a less loaded machine, with the IQ build's proof still one bounded task of 7
cycles, took 550 s.

.. list-table::
   :header-rows: 1
   :widths: 22 50 14 14

   * - Cover
     - Case
     - Task
     - Step
   * - ``c_frame``
     - a round leaves as a frame
     - ``zq_queue.sby`` ``cover``
     - 22
   * - ``c_gap_range``
     - a gap frame names a range of two or more rounds
     - ``zq_queue.sby`` ``cover``
     - 23
   * - ``c_depth_drop``
     - the head is dropped by the ``DEPTH`` rule
     - ``zq_queue.sby`` ``cover``
     - 24
   * - ``c_full_drop``
     - the head is dropped with 31 tokens waiting
     - ``zq_queue.sby`` ``cover``
     - 52
   * - ``c_full_wrapped``
     - the queue has been full and its FIFO's write pointer has wrapped twice
     - ``zq_queue.sby`` ``cover``
     - 85
   * - ``c_head_wait``
     - a waiting head round stays 2 cycles with the decoder ready
     - ``zq_queue.sby`` ``cover``
     - 26
   * - ``c_swap_both_banks``
     - a swap completes after records of it took both banks
     - ``zq_swap.sby`` ``cover_iq`` and ``cover_adc``
     - 4 and 4
   * - ``c_swap_both_busy``
     - a swap completes after both banks were in use at once (ADC build)
     - ``zq_swap.sby`` ``cover_adc``
     - 4
   * - ``c_swap_late``
     - a swap-late record
     - ``zq_swap.sby`` ``cover_iq`` and ``cover_adc``
     - 2 and 2
   * - ``c_swap_restart``
     - a restart while a swap is pending
     - ``zq_swap.sby`` ``cover_iq`` and ``cover_adc``
     - 2 and 2

Assumptions
~~~~~~~~~~~

Each assumption on an input that the design's own RTL drives is asserted where
that input is driven. The others are the sizes of the proof or stand for a
part of the design that is left out.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Assumption
     - Asserted in the RTL
   * - Tokens are handed over in round order, each from the round after the
       previous token's end, from 0 after reset (queue)
     - ``a_handover_order`` (round queue)
   * - A skip range is not reversed (queue)
     - ``a_skip_range`` (round queue). The proof takes ranges of 1 to 4
       rounds, the design up to 2^15.
   * - ``DEPTH`` and ``DATA_COUNT`` are held (queue)
     - ``a_config_static`` (detector assembler) while the assembler is busy,
       ``a_static_drained`` (register file)
   * - Slot and arrival count 0, no restart, 2 checks, ``DATA_COUNT`` up to 2,
       ``DEPTH`` 1 to 3, 8 output beats (queue)
     - none, sizes and parts of the proof
   * - No swap request while a swap is pending (swap)
     - ``a_request_idle`` (epoch)
   * - No swap request in a restart cycle (swap)
     - ``a_request_restart`` (epoch)
   * - No restart while a bank is taken or in use (swap)
     - ``a_restart_banks_idle`` (core)
   * - No firmware parameter access while a swap is pending (swap)
     - ``a_fw_not_pending`` (core)
   * - A bank is held 1 cycle (IQ build) or 1 to 6 cycles (ADC build) (swap)
     - none, the model of the bank users. ``a_swap_drain_bound`` (core)
       checks the resulting completion bound in simulation.

Concurrent assertions in the RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Property
     - Assertions
   * - rounds leave in order, gap range and count
     - ``a_head_in_order``, ``a_gap_contiguous``, ``a_gap_rounds_span`` and
       ``a_gap_rounds_saturate`` (round queue)
   * - output FIFO never overflows
     - ``a_credits_cover_fifo`` and ``a_credits_used`` (round queue)
   * - each check once per frame
     - ``a_checks_once``, ``a_entries_once`` and ``a_slice_bound`` (frame
       emitter)
   * - a waiting head round leaves within ``O + 12`` cycles with the output
       ready
     - ``a_progress`` (round queue)
   * - only the oldest round dropped, only above ``DEPTH`` or with 31 tokens
       waiting
     - ``a_drop_rule``, ``a_drop_oldest`` and ``a_held_tokens`` (round queue),
       with token and round counts of their own
   * - an offered job waits at most as many cycles as a final frame has beats
       (2 at the proof's size)
     - ``a_job_wait`` (round queue)
   * - no job, frame or drop names a round not yet handed over
     - none of its own. It follows from ``a_handover_order`` and
       ``a_head_in_order`` (round queue) while fewer than 2^15 rounds are in
       flight.
   * - bank by round while a swap is pending
     - ``a_swap_bank`` (tagger, IQ build; trigger selection, ADC build)
   * - shadow bank and firmware
     - ``a_shadow_not_read`` (IQ lanes), ``a_fw_not_pending`` and
       ``a_fw_not_at_swap`` (core), the firmware check of the feedline
   * - swap completion bound
     - ``a_swap_drain_bound`` (core), ``a_reached_kept`` (epoch)
   * - round buffer slot keeps its round until it leaves
     - ``a_owner_kept``, ``a_claim_free`` and ``a_leave_owned`` (round buffer,
       ADC build)
   * - arrival mask of a slot, from its round token until the round leaves
     - ``a_mask_kept`` (round buffer, both builds), against a copy of each
       slot's mask
   * - every record written or discarded, into its own round's slot
     - ``a_record_outcome`` and ``a_put_owner`` (round buffer, ADC build),
       ``a_record_ahead`` (core). ``a_put_owner`` takes the slot's owner as
       below.
   * - arrival bits, slot counts and head flag
     - ``a_arrival_once`` and ``a_arrival_count`` (owned slots only, the
       count at the head and the written slot) and ``a_head_done`` (round
       buffer, ADC build)
   * - abandoned records counted at a skip
     - ``a_abandoned_count`` (round buffer, ADC build)
   * - records into their own round's slot, slots free at a handover, the
       head round complete when its frame starts (IQ build)
     - ``a_record_slot``, ``a_mask_slot``, ``a_leave_queued`` and
       ``a_start_count`` (round buffer, IQ build)
   * - a record of the round that owns its slot is written, never discarded
     - ``a_owner_written`` (round buffer, both builds). The ADC build
       excepts a round that leaves in the record's check cycle. In the IQ
       build a record of an abandoned round is never taken for one of the
       owner, and it must be written while it lies within the kept rounds.
       It and
       ``a_put_owner`` take each slot's owner from a record of their own,
       built from the handover, leave, restart and record ports as the
       specification states the rule (Detector frames, Round buffer, and
       Frames in the ADC build), not from the owner registers they check.

The two owner checks were run in the simulator on copies of the round
buffer with a fault planted in its owner registers. The copies are not kept.

* ADC build, the owner round loaded one higher at a handover:
  ``a_owner_written`` fired in ``assembler_adc_1`` and
  ``assembler_adc_span``. With the checks that read the owner registers,
  no round buffer assertion fired on the same copy.
* ADC build, the owner round not loaded at handovers of rounds with bit 2
  set, in a directed bench of 4 slots, not kept either: a late record
  of the round that had left slot 0 was written into it once round 4 owned
  it, and ``a_put_owner`` fired, and a record of round 4 was discarded and
  ``a_owner_written`` fired. The former checks stayed silent. In the test
  runs of the other ADC copies ``a_put_owner`` did not fire.
* IQ build, the owner round not loaded, the owned flag not set, or the
  handover's slot register one higher: ``a_owner_written`` fired in
  ``assembler_span`` (and in ``top_wide_resync`` for the first). The
  former check fired on the first two and, once only, on the third.
  ``assembler`` passes with the owned flag fault, because its kept range
  holds every round in flight.

An ADC copy whose owned flag is never set was caught in ``assembler_adc_1``
and ``assembler_adc_span`` by ``a_leave_owned`` and by the round queue's
``a_records_arrive``, and not by the owner checks, before both runs stopped
at 2,000 errors.
