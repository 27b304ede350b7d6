Known issues
============

This list holds every failing test, missed target and feature not yet built,
and the weaknesses we know of, each with its reason. Work lands with these
open; a release closes them.

Features not built
------------------

* The ADC build's top is not built: the trigger expander, the record join,
  the four lanes with their parameter banks in flops, the lane merge, the
  resynchronisation generation carried by records, the drain rules of the ADC
  build, its registers and its 48-cycle feedback bound. The front end of one
  feedline (``zq_adc_feedline``) is built and tested as a unit of its own, and
  no top instantiates it yet.
* The calibration statistics are built and wired in the IQ build only. The
  ADC build's merged record stream does not exist yet, so the test of a
  calibration run with 1% OVERRUN records is not written.
* ``make coverage`` reports line and branch coverage of the top-level tests
  in Verilator. The test plan's cover points are not written yet, and the
  feedline and statistics unit testbenches are not part of that run.
* ``make equiv`` of the whole block has not been run, and CI runs neither
  ``make coverage`` nor ``make pnr``. ``make pnr`` takes the feedline unit by
  unit, and the 357 registers between its units are placed in none of them,
  so the wires across unit boundaries are timed only by the port delays. No
  SymbiYosys proof of the round buffer or the swap has been written yet. The
  properties are written as concurrent assertions in the RTL and run in every
  simulation.

Missed targets
--------------

* ``make synth`` of the IQ build meets 600 MHz by its layout estimate (+27 ps)
  but not with an ideal clock and fan-out wires (-31.0 ps, on the low half of
  the statistics moments' saturating add, which synthesis built as a ripple
  chain). Runs on nearly the same RTL while the statistics were pipelined
  ranged from -245 ps to +21 ps.
* ``make synth-fe`` of one feedline meets 600 MHz by its layout estimate
  (+28 ps) but not with an ideal clock and fan-out wires (-89.5 ps, from the
  mixer's control register to the integrator's sums; the interpolation
  products come next). Two restructurings of the mixer products were tried
  and came out at -81 ps and -115 ps, and a two-stage integrator at -152 ps,
  so neither was kept.

Failing tests
-------------

* ``top_random_6`` (the random test with seed 6, found by a sweep of other
  seeds) fails: three frames leave on the port one or two cycles before the
  earliest cycle at which the model lets their round wait, by the
  specification's handover figures (handover at ``max(c + 5, p + 1)``,
  waiting from the handover plus 21). We have not yet found whether the design
  or the stated figures are wrong. It is listed in
  ``dv/tests/known_failing.list`` and does not fail ``make test``.

The coverage run in Verilator (``make coverage``), whose random streams
differ from the simulator's and so give other scenarios for the same seeds,
found these:

* ``top_random_4`` and ``top_random_32`` fail in Verilator. A record takes
  bank 0 where the reference model allows only bank 1, during a swap. Both
  pass in the simulator. We have not yet found whether the design, the
  model's newer exact handover and swap figures, or a testbench race in
  Verilator is at fault.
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
* A swap completes only when no old-bank record is choosing or reading its
  bank. LATE records for rounds below ``R_swap`` arriving every second cycle
  or faster hold it pending for as long as they come, also when no round has
  been opened (seen in ``top_swap_unmapped`` and the tagger unit test, which
  allow it).
* Reuse of a skipped range's slots relies on records reaching the assembler in
  order at a fixed latency, which holds for the single lane of the IQ build.
  The four lanes of the ADC build need another look, and so does the single
  port of the parameter banks, which four lanes cannot share.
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
* The integrator's one-cycle masked sum is near-critical in the feedline,
  because each lane mask fans out to about 512 loads. Its slack has moved
  between -33 ps and +22 ps across runs.
* The carry into the upper half of the ingress's high word count is tested
  only by forcing the counter in the ingress unit testbench, because a natural
  wrap takes 2^39 cycles. That testbench runs in the simulator only, as
  Verilator refuses its force and release.
* The mixer bank is about half of the feedline's area, and its window start
  fans out to about 1,800 loads.
* Near the end of a statistics clear the model accepts either outcome, within
  16 cycles, for a clear request, a ``MOMENT_SELECT`` write, a bin read, the
  clearing bits of ``STATS_STATUS``, capture reads and ``CAPTURE_STATUS``.
  Records that arrive while the clears started by reset end are settled from
  the totals the block reports, checked only for oldest-first order.
* Saturation of ``COUNT``, ``SUM_I``, ``SUM_Q`` and of a histogram bin cannot
  be reached in simulation time and is not tested. ``SUM_II``, ``SUM_QQ`` and
  ``SUM_IQ`` saturate in ``stats_saturation``.
* The statistics clear's RAM walk runs one cycle (moments) or two cycles
  (histogram) past the window that ``STATS_STATUS`` shows. Firmware reads
  wait for it, so it is not visible at the ports.
* The clear walk, the firmware read port and the RAM hook-up of the moments
  and of the histogram are written out twice, once in each module. One shared
  store module would serve both.
* ``CNT_STAT_OVERFLOW`` and ``CNT_STAT_SKIPPED`` are read by the testbench
  only at quiet points, so their delay bound of 16 cycles is not checked.
* The statistics add about 24,800 um2, mostly 62 register-file macros.
  Packing two bins per 64-bit word would halve the histogram's macros.
