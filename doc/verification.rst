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

The models are built with ``-O0`` (``COV_OPT``), because the top-level tests
end up in one C++ function that takes over ten minutes to compile with
``-Os``. That choice was made when the run held the IQ top-level tests only.
Unoptimized runs of the whole list take about five times as long as in the
simulator, so an optimized build may now cost less in total. This has not
been measured. Verilator skips its own step, and its make the compiles, when
no source has changed.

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

Cover points
------------

The cover points are covergroups in ``dv/tb/tb_cover_units.sv``,
``dv/tb/tb_cover.sv`` and ``dv/tb_adc/tb_adc_cover.sv``. They are bound into
the design by ``bind``, and compiled only into the coverage models of the two
top-level testbenches (``tb_coverage.f`` and ``tb_adc_coverage.f`` beside their file
lists). Verilator's ``get_coverage()`` returns 0, so the run counts every bin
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
access, taken from the register file's check cycle. The tie is read at the
LLR unit's clamp stage, five cycles after its input, which the point's bind
assumes.

In the coverage models every instance of a bound covergroup reads the
signals of one instance. The units with several instances in the ADC build
(lanes, feedback ports, feedlines) therefore pass their values to
``sample()``, and the counts of all instances are summed.

Results
-------

A complete ``make coverage`` over the whole test list has not been run yet.
The figures below are from partial runs on a heavily loaded machine, summed
up by ``--report``, and show only where the run stands. They hold 10 of the 24
ADC top-level tests (``adc_smoke``, ``adc_model_smoke``, ``adc_same_end``,
``adc_silent_feedline``, ``adc_stuck_trigger``, ``adc_registers``,
``adc_zero_gap``, ``adc_stalled_head``, ``adc_far_trigger``,
``adc_reset_traffic``) and all 36 unit
test lines, of which 33 pass. No IQ top-level test ran, because the IQ model of that
time stopped on a fault of the cover points, so the files of the IQ build
alone (``zq_iq_top``, ``zq_iq_ingress``, ``zq_core``, ``zq_param_bank``) have
no point, and the IQ row covers the shared files only.

========================  ===================  ===================  ==================
scope                     lines                branches             make target
========================  ===================  ===================  ==================
ADC build                 99.4% (1,766/1,776)  98.7% (888/900)      ``make coverage``
whole ``rtl/``            99.4% (1,766/1,776)  98.7% (888/900)      ``make coverage``
IQ build (shared files)   99.3% (1,336/1,346)  98.2% (640/652)      ``make coverage``
========================  ===================  ===================  ==================

Of the 75 cover points of the ADC build, 58 were reached. That model still
had the covergroups that read one instance's signals in every lane and
feedline, so the points of those units were counted for one instance only.
Three unit tests failed in that run in Verilator only (``lane``,
``regfile_adc`` and ``regfile_adc_2``). Their testbenches marked values they
do not know with X, which Verilator reads as 0. With explicit flags in place
of the marker, the three pass in Verilator (``make coverage
COV_TESTS="lane regfile_adc regfile_adc_2"``) as in the simulator.

Formal proofs
-------------

``make formal`` runs SymbiYosys on small harness modules in ``dv/formal``.
Each harness instantiates the RTL units unchanged, drives their inputs freely
under the rules of the specification, and checks its properties as immediate
assertions, because the proof front end takes no other form. Where a proved
rule is also written as a concurrent assertion in the RTL, that assertion runs
in every simulation. The known issues name the proved rules that have none.
A proof that fails, ends undecided or does not finish fails the target.

Round queue and frame emitter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness ``zq_queue_harness`` holds the round queue and the frame emitter
of the IQ build's configuration, with an output FIFO of 8 beats, 2 checks, 0 to
2 data entries and ``DEPTH`` from 1 to 3. The handover is free: a round token
or a skip of 1 to 4 rounds in any cycle, rounds numbered from 0 after reset,
each final or not. The slot and arrival count of a token are 0, because only
the round buffer reads them. The round buffer is left out. Its head flag and read data
are free inputs. A model of the output
FIFO takes the beats and pops them when the decoder is ready.

Rounds take 21 cycles from their handover to the head of the queue, so a
bounded proof sees the first rounds leave from about cycle 24.

Swap
~~~~

The harness ``zq_swap_harness`` holds the epoch controller with a user of the
banks that takes a bank for a record (IQ build) or a trigger (ADC build) by
the rule of the package functions that the tagger and the trigger selection
call. A record holds its bank for the cycle after it takes it (IQ build). A
trigger holds it for 1 to 6 cycles (ADC build), which stands for its window,
its alignment and its records' way to the lane, 1,240 cycles at most in the
chip. The request, restart, window base ``h``, highest round and record rounds
are free. The input rules are those of the register file: no request while a
swap is pending, no restart with a bank in use, and firmware reaches the
parameters only with no swap pending.

Proof list
~~~~~~~~~~

The wall times were measured by ``make formal`` on the shared, loaded build
machine. The unbounded proof of the frame properties (``sby -f
dv/formal/zq_queue.sby frame_pdr``) takes about five minutes, so ``make
formal`` runs the bounded one and the unbounded one is run by hand.

.. list-table::
   :header-rows: 1
   :widths: 40 18 14 14 14

   * - Property
     - Sizes
     - Depth
     - Engine
     - Result
   * - Every round leaves once and in order, as a frame or inside a gap range
       that starts at the next round and counts its rounds. Only the oldest
       round is dropped, and only while more than ``DEPTH`` rounds are held or
       31 tokens have been handed over. (``zq_queue.sby``, task ``order``)
     - as above
     - 27 cycles
     - abc bmc3
     - pass, 14 s
   * - Every job has a gap or a frame, and waits at most 2 cycles for the
       emitter once offered. The output FIFO never overflows. A
       frame reads its slices in order from its first, and every slice marks
       exactly the positions below ``CHECK_COUNT`` as checks, so each check
       appears once per frame. (``zq_queue.sby``, task ``frame``)
     - as above
     - 43 cycles, and unbounded in task ``frame_pdr``
     - abc bmc3, and abc pdr
     - pass, 14 s (40 s on a busier machine), and pass, 314 s
   * - While a swap is pending, the bank of a record is a function of its
       round: the old bank below ``R_swap``, the new one at or above it. No
       swap-late record reads a bank. With no swap pending the shadow bank is
       not in use, and firmware never meets a bank in use. The round
       condition is kept once it holds, and the swap completes in ``X`` or
       ``X + 1``. (``zq_swap.sby``, task ``iq``)
     - IQ build
     - unbounded
     - smtbmc yices, k-induction of 4 steps
     - pass, 1 s
   * - The same properties, with the swap completing within ``X + 6`` for
       triggers that hold their bank 6 cycles at most.
       (``zq_swap.sby``, task ``adc``)
     - ADC build, banks held 1 to 6 cycles
     - unbounded
     - smtbmc yices, k-induction of 4 steps
     - pass, 1 s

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
   * - a waiting round leaves with the output ready
     - ``a_progress`` (round queue)
   * - only the oldest round dropped, only above ``DEPTH``
     - none, the drop condition is the queue's own expression
   * - an offered job waits at most 2 cycles
     - none, the bound holds only for frames of up to 4 entries
   * - bank by round while a swap is pending
     - none yet
   * - shadow bank and firmware
     - ``a_shadow_not_read`` and ``a_fw_not_at_swap`` (IQ core and ADC top),
       the firmware check of the feedline
   * - swap completion bound
     - ``a_swap_drain_bound`` (IQ core and ADC top), ``a_reached_kept`` (epoch)
