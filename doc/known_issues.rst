Known issues
============

This list holds every failing test, missed target and feature not yet built,
and the weaknesses we know of, each with its reason. Work lands with these
open; a release closes them.

Features not built
------------------

* The ADC build (sample ingress, NCO and mixer bank, decimating integrator and
  kernel filter, four lanes and their merge) is not built. Its configuration
  values are defined in the package, and the trace generator of the C model
  already produces raw samples for it.
* Calibration statistics (moments, histogram, capture buffer) are not built.
  The specification gives the rule for which records they take.
* ``make coverage`` reports line and branch coverage of the top-level tests
  in Verilator. The test plan's cover points are not written yet.
* ``make equiv`` of the whole block has not been run, and CI runs neither
  ``make coverage`` nor ``make pnr``. No SymbiYosys proof of the round buffer
  or the swap has been written yet. The properties are written as concurrent
  assertions in the RTL and run in every simulation.

Missed targets
--------------

None at present.

Failing tests
-------------

None at present.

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

Weaknesses
----------

* ``make synth`` meets 600 MHz at the slow corner with small margins (about
  +25 ps on the layout estimate and +29 ps with an ideal clock and fan-out
  wires). Between runs with no change to the paths concerned, the ideal-clock
  figure has been seen to move from -96 ps to +36 ps, because synthesis sizes
  cells against its layout estimate only. The feedback latency is 24 cycles,
  the limit, so no stage can be added on the feedback path.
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
* The read-valid and bank-select flops inside the RAM wrappers have no reset,
  because the wrappers have no reset port. They steer only read data, which
  no unit uses before its own read.
