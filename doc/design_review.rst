Design review
=============

The plan was reviewed before design work against the requirements and the
plan alone. Concrete cases were worked through it, and the faults they showed
are listed here. A second reading of the plan added further cases. Each row
below gives the failing case, its severity, the fix now in the specification
(or the reason for none) and the test that covers it. Tests are named by
their line in the test list or, for top-level tests, by their ``+test=``
name, and unit tests also by their testbench.

Faults found in the plan
------------------------

.. list-table::
   :header-rows: 1
   :widths: 38 8 34 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - One channel of round r lags while rounds r+1 to r+15 complete. With 16
       slots and a drop test at the emit pointer plus DEPTH, the round opened
       next is dropped or overwrites slot r during its read. Sixteen rounds
       interleaved channel by channel do the same.
     - high
     - Round slots indexed by round modulo 128 with a stored tag. DEPTH counts
       only rounds that have been handed over and whose records have all
       reached their slots.
     - ``lagging_channel``; slot-tag assertion in the assembler; round buffer
       proofs ``zq_round_buffer.sby`` ``iq`` (IQ build, unbounded),
       ``iq_kept`` (IQ build, 7 cycles), ``slots`` (ADC build, unbounded) and
       ``writes`` (ADC build, 12 cycles), all with any number of rounds in
       flight
   * - DEPTH 4 with a bursty decoder. A drop, an accepted round and a second
       drop cannot be kept in one dropped range, so a round is swallowed or
       half dropped and the emitter hangs.
     - high
     - Head drop. The oldest waiting round is dropped whole, so dropped rounds
       are contiguous behind the last frame and one range suffices.
     - ``backpressure_depth``; ``tb_zq_detector_assembler``; proof
       ``zq_queue.sby`` ``order`` with covers ``c_gap_range`` and
       ``c_depth_drop``
   * - A swap requested after the last round of a run waits for a window base
       that never moves, so the next run uses the old set and every later
       shadow write is refused.
     - high
     - The swap completes when the base reaches ``R_swap`` and no old-bank
       record is in flight, at once when no round has opened, and on restart.
     - ``swap_after_run``; ``tb_zq_shot_tagger``; proofs ``zq_swap.sby``
       ``iq`` and ``adc`` (completion bound); ``adc_restart_swap`` (ADC
       build: at once after a restart that follows a run)
   * - ADC build. A silent feedline or a 15-round jump puts up to 480 timeout
       erasures into the lanes at once, a lane FIFO overflows and a round
       never completes.
     - high
     - Timeout erasures are no longer records. Each closed round is handed to
       the assembler with its arrival mask, and missing positions become
       erasures when the frame is read, so nothing enters the lanes.
     - ``lagging_channel``, ``random`` (IQ build); ``adc_silent_feedline``
       (ADC build, with merge FIFO overflow assertions); ``a_mask_kept``;
       round buffer proofs ``zq_round_buffer.sby`` ``iq`` and ``slots``
       (arrival mask read back, unbounded)
   * - D 4, B 60. Window A ends at lane 0 of a word and window B starts at lane
       2 or 3, so one split lane puts a gap sample into a window.
     - medium
     - Per-word close lane, start lane and lane-valid mask in the ingress.
     - ``feedline_gaps`` (gaps of 0 to 3 samples at every start lane, D 4 and
       B 60, and other D) in ``tb_zq_adc_feedline``
   * - ADC build. Feedline 0 takes the old bank for round 40, and a swap
       request before the tagger opens round 40 sets ``R_swap`` to 40, so
       feedline 1's trigger for round 40 takes the new bank.
     - medium
     - ``R_swap`` is taken at the entry points from the newest round opened,
       counting an entry of the request cycle, and the bank is a function of
       the round alone.
     - ``swap_race``; ``tb_zq_shot_tagger``; ``adc_swap_mid_round`` (ADC
       build: swap requests between and beside the triggers of an open round
       on different feedlines); ``adc_swap_mid`` (requests between rounds,
       kernels and shifts included); proofs ``zq_swap.sby`` ``iq`` and
       ``adc`` (bank by round)
   * - With one or two checks per round, a header beat plus a payload beat per
       frame leaves more slowly than one record per clock arrives, so rounds
       are dropped with the decoder ready.
     - medium
     - The first beat carries the header and two entries, so a frame of N
       entries takes ``ceil((N + 2) / 4)`` beats, never more than N.
     - ``few_checks``
   * - The histogram channel can receive one record per clock, but a
       single-port read-modify-write updates only every second cycle.
     - medium
     - 1R1W histogram RAM with forwarding.
     - ``stats_hist_rate``, ``stats_clear_edge``; ``tb_zq_cal_stats``
   * - DEPTH 16 allowed 17 rounds in 16 slots, so a record wrote the slot being
       emitted.
     - medium
     - Covered by the first row. A slot is released only after its last read.
     - slot-tag assertion, run in every test

Cases from the second reading
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 38 8 34 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - After a link outage the source resumes 40 rounds past the window base.
       Every entry is out of range, only an opened round moves the base, so no
       frame ever leaves, and a swap requested meanwhile never completes.
     - high
     - Two consecutive out-of-range entries with equal or neighbouring rounds
       resynchronise the tagger: held rounds are abandoned, the range up to the
       new round is reported in a gap frame and the window restarts behind it.
       Only in-range entries move the newest-opened round used for ``R_swap``.
     - ``resync``; ``tb_zq_shot_tagger``
   * - 8 checks, DEPTH 1, decoder always ready. A round closes at the tagger
       16 cycles before its records reach the assembler, so counting closed
       rounds as waiting drops every round.
     - high
     - A handed-over round waits only after a delay equal to the lane latency,
       when all its records are in its slot. DEPTH counts waiting rounds only.
     - ``few_checks`` at DEPTH 1
   * - A data qubit measured in a regular round counts toward the frame, so the
       frame leaves before the last check arrives, with a stale entry.
     - high
     - A data channel in a regular round has status EXTRA: classified and on
       the feedback port, but not in the frame and not counted.
     - ``data_in_regular``; ``tb_zq_shot_tagger``
   * - A shadow-window read during a pending swap takes the single port of a
       bank that the datapath is reading.
     - medium
     - Reads and writes of the parameter window are refused with SLVERR while
       a swap is pending, and counted.
     - ``shadow_read_pending``; ``tb_zq_regfile``; ``adc_pending_writes``
       (ADC build: both banks unchanged, staging included)
   * - Erasure records without an IQ point would enter the calibration
       moments with I and Q of 0.
     - medium
     - Only classified records with a prepared label update the statistics.
       Timeout erasures are not records.
     - ``stats_unlabelled`` (label 3 and UNMAPPED records leave the moments,
       the histogram and the skip count unchanged)
   * - The first round of a run combines its LLRs with the last round of the
       previous run.
     - medium
     - Reset, restart, a gap frame and every final frame erase every stored
       previous-round value, so the next detectors are erasures.
     - ``restart_prev``; ``tb_zq_detector_assembler``

Review of the ADC build's integration
-------------------------------------

The plan for the ADC build's integration was read in the same way, with the
specification of the IQ build beside it, and these cases were worked through
the ADC build as a whole. The fixes are in the plan and, where built, in the
specification.

.. list-table::
   :header-rows: 1
   :widths: 38 8 34 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A swap is pending for round 7, whose triggers were all tagged, so the
       round was handed over while its old-bank window runs for another 1,100
       cycles. ENABLE is cleared, the lanes are empty, so the IQ build's rule
       says drained. RESTART completes the swap, and firmware rewrites the old
       bank while the window still reads it.
     - high
     - Drained also requires no pending trigger, no open window, empty
       expander, record, lane and merge FIFOs, and every handed-over round
       waiting or gone. RESTART advances a generation that records carry, so
       records from before it never match a slot.
     - ``adc_drain_restart``; ``adc_drain_busy`` (OVERRUN records in
       flight); round buffer proofs ``zq_round_buffer.sby`` ``slots``
       (unbounded) and ``writes`` (12 cycles)
   * - Stalled decoder, DEPTH 1. Round r's window records are still inside a
       1,200-cycle window while rounds r+1 and r+2 complete from OVERRUN
       erasures, so r+1 is dropped and its gap frame leaves before frame r.
     - high
     - Only the head of the round queue is dropped. While the head is handed
       over but not yet waiting, drops wait until it is.
     - ``adc_stalled_head``; ``tb_zq_assembler_adc``; proof
       ``zq_queue.sby`` ``order`` (head drop only)
   * - A trigger held high for 1,000 cycles on one feedline makes 8,000
       OVERRUN entries, which delay the other feedlines' window tags past the
       feedback bound and overflow a queue.
     - high
     - Each trigger port has a ready, low while the feedline's trigger queue
       is full, so no trigger is lost. OVERRUN entries queue behind window
       entries.
     - ``adc_stuck_trigger``; ``tb_zq_trig_expander``; trigger ready and
       queue in the feedline front end (``tb_zq_adc_feedline``)
   * - A far out-of-range trigger, or one whose tones are all unmapped, raises
       the epoch controller's highest round, so a swap request takes an
       ``R_swap`` far in the future and stays pending.
     - medium
     - The range and map verdict of a trigger is taken at acceptance against
       that cycle's window base, and only in-range triggers with a mapped tone
       raise the highest round.
     - ``adc_far_trigger``; ``tb_zq_trig_select``

Faults found while building the ADC build
-----------------------------------------

These came up while the ADC build was designed against its specification,
from the block model's random tests and from questions on the specification.

.. list-table::
   :header-rows: 1
   :widths: 38 8 34 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An OVERRUN trigger whose entries the rules make LATE or DUPLICATE wrote
       its erasures into the round's slot, so the slot held more records than
       the round counted and the round never became waiting.
     - high
     - Records carry an ``in_frame`` flag from the tagger (NORMAL, or OVERRUN
       where the rules give NORMAL), and only those write a slot.
     - ``adc_model_random_1``, ``adc_model_random_2``; ``tb_zq_assembler_adc``
   * - Records of rounds abandoned by a resynchronisation reach the
       assembler up to a window later and would be counted into a slot that a
       new round has taken.
     - high
     - Records and round tokens carry a generation. A slot has an owner from
       its handover, counts of unowned slots are cleared at a skip report, and
       records that match neither the owner nor the current generation are
       discarded and counted.
     - ``tb_zq_assembler_adc``; ``adc_model_random_2``; round buffer proofs
       ``zq_round_buffer.sby`` ``slots`` (unbounded), ``writes`` and
       ``abandoned`` (12 cycles)
   * - A far trigger's entry tagged after another resynchronisation moved the
       window base past its round would resynchronise backwards over about
       65,000 rounds.
     - medium
     - Such an entry stays OUT_OF_RANGE but cannot be the second entry of a
       resynchronisation.
     - ``tb_zq_shot_tagger_adc``
   * - A head round waiting for a 2 us window holds the queue while OVERRUN
       entries keep completing later rounds, until the 32-entry queue is full.
     - medium
     - DEPTH drops still wait for the head, but a queue one entry short of
       full drops the head at once, waiting or not. Its later records are
       discarded and counted.
     - ``adc_stalled_head``; ``tb_zq_assembler_adc``; proof
       ``zq_queue.sby`` ``order`` with covers ``c_full_drop`` and
       ``c_full_wrapped``
   * - A window trigger with an empty tone mask still gives a result, which
       the record join would have paired with the next window's records.
     - medium
     - The expander sends a descriptor for every window trigger, with a
       record count of 0 for an empty mask.
     - ``join_1``; ``adc_same_end``
   * - The highest round taken from four trigger ports fed ``R_swap`` in the
       same cycle and did not fit 600 MHz.
     - low
     - The accepted triggers are registered first, and no trigger is accepted
       in the cycle a swap request takes effect.
     - ``adc_swap_mid``; ``tb_zq_trig_select``

Changes made during design
--------------------------

* The plan injected timeout erasures as records, which needed idle cycles on
  the input stream and bounded queues. Handing the arrival mask over with each
  closed round removes the injection and its bubbles, and the input accepts a
  point on every clock while enabled.
* The round buffer has 128 slots. The tagger holds at most 32 rounds, up to
  ``ZqLaneLatency + 1`` closed rounds can be on their way to the assembler,
  and up to ``DEPTH + 1`` wait for the decoder, so 64 slots could collide.

Review of the resynchronisation rule
------------------------------------

The resynchronisation of the ADC build was changed to pair lead entries per
feedline. The changed specification was read again with the requirements,
and cases were worked through it before the RTL was written. The first three
rows came up while the change was written, the last from the reading.

.. list-table::
   :header-rows: 1
   :widths: 38 8 34 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Far triggers of rounds 500 and 600 accepted together on feedlines 0 and
       1 give alternating OUT_OF_RANGE entries, which never form a pair, so
       no feedline resynchronises and no frame leaves while both send.
     - high
     - One pending entry per channel group (per feedline in the ADC build, one
       group in the IQ build), which only mapped entries other than
       OUT_OF_RANGE and resynchronisations clear.
     - ``tagger_adc_resync`` (feedlines resuming at 500 and 600, at 500 and
       502, and all four at 700); ``adc_resync``
   * - A single far trigger with two enabled tones resynchronises on its own,
       because its entries are consecutive OUT_OF_RANGE entries of one round.
       One stray trigger then abandons every held round and can leave the
       other feedlines LATE for many rounds.
     - medium
     - Only the lead entry of a trigger (its first enabled tone, marked by the
       expander) can start or complete a pair.
     - ``tagger_adc_resync`` (single far trigger); ``expander`` (lead flag)
   * - After feedline 0 resynchronises at 501, the entries of feedline 1's far
       trigger of 503, accepted before the window base moved, pair with each
       other and resynchronise again, abandoning round 502 of feedline 0.
     - medium
     - A far entry that finds ``d < 32`` when tagged can become a pending
       entry but cannot complete a pair. This also covers a far entry behind
       the window base.
     - ``tagger_adc_resync`` (resuming at 500 and 502, far entries inside the
       window), ``tagger_adc`` (far entries behind the base)
   * - Feedlines 0 and 1 resume at round 1,000 and feedlines 2 and 3 at 1,100.
       Feedline 0 resynchronises, and every in-range entry of feedlines 0
       and 1 clears the pending entries of 2 and 3, so their checks are
       timeout erasures in every later frame and nothing names the feedlines.
     - medium
     - The window stays with the feedlines in step. ``OUT_OF_STEP`` names
       such a feedline after 16 consecutive stray lead entries, and firmware
       brings it back by a restart. Letting such a feedline move the window
       would make in-step feedlines take turns with it.
     - ``tagger_adc_resync`` (resuming at 500 and 600); ``adc_resync``;
       ``adc_out_of_step``

Faults found in the RTL
-----------------------

The built units were read against the specification in the same way, and
long random runs were added on further seeds.

.. list-table::
   :header-rows: 1
   :widths: 38 8 34 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A resynchronisation that jumps nearly half the round range while an
       older round waits for output space makes the new round look behind the
       next round to emit, so its records are discarded and its frame carries
       the slot's old contents.
     - high
     - A record is kept while its unsigned distance from the next round to
       emit lies within the pending rounds and the tagger's held window.
     - ``tb_zq_detector_assembler`` (far resynchronisation phases)
   * - A TIMEOUT of 0, a DEPTH out of range or a parameter state of 3 was
       counted in ``CNT_REFUSED`` while not drained or while a swap was
       pending.
     - medium
     - Bad values are checked before the counted refusals.
     - ``tb_zq_regfile``; ``drain_status`` (a zero ``TIMEOUT`` and a ``DEPTH``
       of 17 while a round is held after ENABLE is cleared)
   * - Several long resynchronisations behind a stalled decoder merge into one
       gap frame of 2^15 rounds or more, which its first and last round cannot
       express.
     - medium
     - Gap frames carry the number of rounds in their range, saturating at
       65,535.
     - ``top_long_gap``, ``tb_zq_detector_assembler`` (merged long ranges)
   * - A stream of points on a disabled channel holds a swap pending after the
       window base has passed ``R_swap``, because their UNMAPPED records were
       counted as old-bank records in flight.
     - medium
     - Only records that read a bank are counted in flight.
     - ``top_swap_unmapped``
   * - LATE records below ``R_swap`` every second cycle hold a swap pending,
       also when no round has been opened.
     - low
     - Fixed later by the swap-late rule, see the review of the swap progress
       rule below.
     - ``tb_zq_swap``, ``tb_zq_swap_adc``
   * - The slot checks of the round buffer judged a round pending by a 16-bit
       distance, which aliases once 2^16 rounds are pending behind a stalled
       decoder, so an assertion fired on correct behaviour.
     - low
     - The checks hold a handed-over round until the queue takes or drops it.
     - ``tb_zq_detector_assembler`` (merged long ranges)
   * - Records were kept up to 65 rounds past the newest handover, one more
       than the specification's 64.
     - low
     - Compare fixed. No record the tagger counts can reach that far, so no
       test can see it.
     - none
   * - The firmware read data of the parameter banks was not checked to hold
       between reads, so a wrong reset value of the read flag went unseen.
     - low
     - Assertion in the lane testbench, with resets between firmware reads.
     - ``lane``
   * - The waiting queue drops a round at 31 entries, not 32.
     - low
     - The specification now gives 31.
     - ``tb_zq_detector_assembler``
   * - The tagger's timer assertion let a round stay open until
       ``TIMEOUT + 25`` cycles after its opening, so a timer one cycle later
       than the specification's interval would have passed every test.
     - low
     - The assertion fires from the cycle in which an entry accepted
       ``TIMEOUT + 24`` cycles after the opening decides.
     - ``tagger``, ``tagger_adc``, ``top_timeout_entry``,
       ``adc_silent_feedline``
   * - The expander keeps room in both queues of a feedline for a trigger of
       unknown class and does not count the grants of the cycle, so ready can
       fall with one window trigger queued.
     - low
     - None in the design. The specification gives the queue depths, the
       smallest fill at which ready can fall and the 33-cycle bound that keeps
       zero-gap windows of 60 cycles on all four feedlines from being held
       off.
     - ``expander_zero_gap``
   * - ADC build. A queue-full drop releases an incomplete head round in cycle
       D. Its record that reaches the assembler in cycle D - 1 is checked in
       cycle D, finds the slot leaving and is neither written nor counted in
       ``CNT_DISCARDED``.
     - low
     - The specification fixes the boundary: records are checked in the
       cycle after they arrive, against the queue after that cycle's drop,
       so records from cycle D - 1 on are discarded and counted. The round
       buffer counts the record that finds its slot leaving.
     - ``tb_zq_assembler_adc`` (capacity drop while the missing records
       arrive, exact count and drop cycle); round buffer proof
       ``zq_round_buffer.sby`` ``slots`` (unbounded)
   * - Two resynchronisations of about 2^15 rounds each, waiting in the
       queue's delay line or behind a stalled decoder, put 2^16 rounds
       between the next round to emit and the newest handover. The kept range
       wraps, and a record of a round handed over after them is discarded.
       The IQ build's frame reads what the slot held before, and the ADC
       build's round waits until a queue-full drop or a restart.
     - high
     - A record of the round that owns its slot, from its handover until it
       leaves, is always written. The IQ build keeps the owner round per
       slot, and in the ADC build the owner match decides alone.
     - ``tb_zq_detector_assembler`` and ``tb_zq_assembler_adc`` (span
       cases), ``wide_resync``, ``adc_wide_resync``; ``a_owner_written`` in
       every simulation; round buffer proofs ``iq_kept`` and ``slots`` and
       both cover tasks

   * - ADC build. One feedline takes an OVERRUN trigger whenever its ready
       is high while all four run zero-gap windows. Its OVERRUN records enter
       the lane in every cycle free of window records, the round robin serves
       the lane one cycle in four while the other lanes drain their bursts,
       and its merge FIFO of 32 overflows. A record is lost, and a round whose
       position it held never becomes waiting.
     - high
     - An OVERRUN record enters its lane only while the lane's occupancy (its
       records between the lane's entry and the merge's output) is below 24,
       and the expander grants a feedline's OVERRUN entries only while fewer
       than 8 are on the way to the lane. The trigger ready carries the
       backpressure. Occupancy stays at or below 32, and the OVERRUN feedback
       bound of 1,024 cycles holds.
     - ``adc_merge_flood``, ``adc_merge_frames``; ``join_1`` and ``join_2``
       (merge flood phase); occupancy, credit and FIFO overflow assertions in
       every ADC test
   * - ADC build. Reset asserts a few tens of picoseconds before the edge that
       ends the write cycle of a kernel tap write. The SRAM's enables come
       from flops with an asynchronous clear and fall inside its setup window,
       so tap ``j`` of all eight tones of the bank can take any value, and no
       status shows it.
     - high
     - Every kernel SRAM pin is driven by a flop without a clear pin. The
       stages of an access take a reset asserted at a clock edge
       (``zq_reset_edge``), and an access cut by reset gives no
       ``fw_done_o``. The layout's sign-off report fails a kernel macro with
       a driver that has a clear or preset.
     - ``kernel_reset_write`` (the macro model corrupts a write whose pins
       move between edges), ``feedline_reset``; the sign-off report of the
       reduced feedline's layout
   * - IQ build. Three resynchronisations together skip more than half the
       round range, and records of a round abandoned by the first arrive
       after the third. The round buffer's slot checks took them for live
       records and stopped the simulation, although the design handled them
       as specified.
     - low
     - The checks match a record against the skips that abandoned its round,
       however many rounds the skips cover.
     - ``assembler_resync_chain``, ``top_resync_span``,
       ``top_resync_span_random``
   * - ADC build. A trigger takes the old bank at acceptance, a
       resynchronisation then puts its round past ``R_swap`` in serial order,
       and a swap request takes effect before its entries are granted. The
       tagger's bank check exempted only far triggers and stopped the
       simulation.
     - low
     - The check lets every trigger accepted before the request took effect
       keep its bank, in queue order.
     - ``tagger_adc_swap``, ``adc_swap_old_bank``

Review of the swap progress rule
--------------------------------

The rule that lets a pending swap complete within a stated bound was read in
the same way, with the requirements and the changed specification, and these
cases were worked through it.

.. list-table::
   :header-rows: 1
   :widths: 38 8 34 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - LATE records of rounds below ``R_swap`` every second cycle, or every
       cycle, hold a swap pending for as long as they come, also when no round
       has been opened.
     - medium
     - From the round condition on, records of rounds below ``R_swap`` are
       swap-late: not classified, no bank read, the old bank reported. The
       swap completes within one cycle of the condition in the IQ build and
       within 1,240 cycles in the ADC build, where a swap-late trigger opens no
       window.
     - ``tb_zq_swap``, ``tb_zq_swap_adc`` (floods every cycle and every second
       cycle, a request with no round opened)
   * - ADC build. The round condition holds, an old-bank window still runs,
       and two far resynchronisations move ``h`` by more than half the round
       range past ``R_swap``. The condition turns false, the swap stalls for
       about 32,000 rounds and new rounds take the old bank.
     - medium
     - The round condition is kept once it holds, until the swap completes or
       a new request or restart clears it. A swap-late entry that is
       OUT_OF_RANGE after such a jump acts on a resynchronisation like any
       other.
     - completion-bound assertions in both tops and a kept-condition
       assertion in the epoch, run in every simulation; ``tb_zq_swap`` and
       ``tb_zq_swap_adc`` for the bound itself. No test drives the
       half-range jump.
   * - A feedline that lags a few rounds sends LATE triggers while a swap
       drains. Its records are swap-late, so for up to 1,240 cycles its
       feedback records carry a hard decision of 0 that a consumer ignoring
       the erasure flag would act on.
     - medium
     - The specification now says that a record with its erasure flag set
       carries no decision and names swap-late records among the causes.
       Listed as a limit.
     - none (a statement of the interface)
   * - A trigger that is swap-late and would also be OVERRUN by its window
       start left the front end's window state and its status open. The
       OVERRUN bound of the ADC build was derived before swap-late triggers
       shared the OVERRUN queues. The IQ build stated no record boundary for
       a queue-full drop.
     - low
     - The specification says that a swap-late trigger leaves ``E`` as it was
       and takes the status of the rules, that the OVERRUN bound already
       counts every queue place as filled, and that the IQ build drops only
       waiting rounds, so the boundary cannot arise there.
     - ``tb_zq_swap_adc``; ``tb_zq_assembler_adc`` for the boundary

Review of the OVERRUN credit rule
---------------------------------

The rules that hold OVERRUN records for room in the merge and give the
expander its credit were read in the same way, with the requirements and the
changed specification alone. The cases were worked by hand and with a small
model of the stated rules, in which the worst OVERRUN feedback latency was
557 cycles and the occupancy peaked at 28. No case lost data or hung.

.. list-table::
   :header-rows: 1
   :widths: 38 8 34 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The OVERRUN feedback bound turned "at least 7 records in every 60
       cycles" into 617 cycles for 72 records. The rate statement guarantees
       only whole periods, 660 cycles, and with the start terms as written the
       sum was 1,028, over the bound of 1,024.
     - medium
     - The argument counts whole periods, and its start terms use the window
       queue's real occupancy (one trigger a feedline) and the merge's drain
       rate: 814 cycles.
     - ``adc_stuck_trigger`` (worst measured 554 cycles), ``adc_merge_flood``
   * - A model writer who reads "OVERRUN record" as a record of status
       OVERRUN never returns credit for UNMAPPED, LATE or OUT_OF_RANGE records
       of OVERRUN or swap-late triggers, and the feedline's ready stays low.
     - low
     - OVERRUN entries and records are defined by the queue their trigger
       passes, whatever the status, and the credit counts from reset.
     - ``adc_merge_flood`` (UNMAPPED and LATE OVERRUN records), ``adc_swap_late``
   * - With the OVERRUN queue held at 7 by the credit, a trigger with an empty
       tone mask could be read as counted in the room rule or not.
     - low
     - A trigger with an empty tone mask is not counted.
     - none (a statement of the interface, as the design did)
   * - The merge's order did not say whether the FIFO granted last is a
       candidate when it is the only non-empty one.
     - low
     - The order is written out: last + 1, last + 2, last + 3, last.
     - ``adc_merge_flood``, ``adc_merge_frames`` (the model follows the
       merge cycle by cycle)
