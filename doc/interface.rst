Zapateado-QRD interface specification
=====================================

Zapateado-QRD turns readout measurements into calibrated log-likelihood ratios
(LLRs), fast hard decisions and soft detector frames for a belief-propagation
decoder. This note specifies what is seen at the ports and registers of the IQ
build (``zq_iq_top``) and of the ADC build (``zq_adc_top``), fully enough to
write a reference model and tests from. The ADC build shares the core's units
and is described at the end, where it differs.

Every accepted point becomes exactly one record. A record is tagged, classified
by a fully pipelined lane at one record per clock, leaves a hard decision on the
feedback port at a fixed latency, and is then written into a round buffer that
emits detector frames in round order. Nothing after the input stream stalls.

Conventions
-----------

* One clock, ``clk_i``, 600 MHz. One asynchronous active-low reset, ``rst_ni``,
  released synchronously inside the block.
* Numbers are two's complement unless marked unsigned. ``sN`` is an N-bit
  signed field, ``uN`` an N-bit unsigned field.
* Round numbers are 16 bits and are compared with serial-number arithmetic:
  ``diff(a, b)`` is ``a - b`` taken modulo 2^16 and read as ``s16``. Round
  ``a`` is after ``b`` when ``diff(a, b) > 0``.
* "Cycle t" counts rising edges of ``clk_i``. A point is accepted in the cycle
  in which ``tvalid`` and ``tready`` are both high.

Configuration
-------------

Both builds are instances of one core with one configuration struct,
``zq_pkg::zq_cfg_t``. Its values for the two builds:

============================  =========  =========
field                         IQ build   ADC build
============================  =========  =========
channels                      256        32
lanes                         1          4
open rounds (tagger)          16         16
held rounds (tagger)          32         32
round slots (assembler)       128        128
frame positions per slot      256        256
maximum DEPTH                 16         16
frame output FIFO (beats)     128        128
============================  =========  =========

A channel is a digitizer channel (IQ build) or a tone (ADC build). Each enabled
channel carries exactly one qubit.

Top-level ports
---------------

Ports are grouped into request and response structs from ``zq_pkg``. The
struct types are type parameters of ``zq_iq_top`` with these defaults.

=====================  =========  ====================  ==========================================
port                   direction  type                  contents
=====================  =========  ====================  ==========================================
``clk_i``              in         logic                 clock
``rst_ni``             in         logic                 asynchronous reset, active low
``s_axil_req_i``       in         ``zq_axil_req_t``     AXI4-Lite requests (see below)
``s_axil_rsp_o``       out        ``zq_axil_rsp_t``     AXI4-Lite responses
``s_axis_iq_req_i``    in         ``zq_axis_req_t``     input points: ``tvalid``, ``tdata[63:0]``, ``tlast`` (ignored)
``s_axis_iq_rsp_o``    out        ``zq_axis_rsp_t``     ``tready``
``m_axis_det_req_o``   out        ``zq_axis_req_t``     detector frames: ``tvalid``, ``tdata[63:0]``, ``tlast``
``m_axis_det_rsp_i``   in         ``zq_axis_rsp_t``     ``tready`` from the decoder
``fb_o``               out        ``zq_feedback_t``     feedback port, valid only
=====================  =========  ====================  ==========================================

``zq_axil_req_t`` holds ``aw_valid``, ``aw_addr[15:0]``, ``aw_prot[2:0]``,
``w_valid``, ``w_data[31:0]``, ``w_strb[3:0]``, ``b_ready``, ``ar_valid``,
``ar_addr[15:0]``, ``ar_prot[2:0]`` and ``r_ready``. ``zq_axil_rsp_t`` holds
``aw_ready``, ``w_ready``, ``b_valid``, ``b_resp[1:0]``, ``ar_ready``,
``r_valid``, ``r_data[31:0]`` and ``r_resp[1:0]``. The protection fields are
ignored. Responses are OKAY (0) or SLVERR (2).

Input points
------------

Each beat of ``s_axis_iq`` carries one integrated IQ point.

=========  ===========  ==============================================
bits       field        meaning
=========  ===========  ==============================================
[15:0]     I            s16, digitizer units
[31:16]    Q            s16, digitizer units
[39:32]    channel      digitizer channel, 0 to 255
[55:40]    round        round number
[56]       final        1 for a final round (data qubits are measured)
[58:57]    prepared     prepared state label 0, 1 or 2; 3 means none
[63:59]    reserved     ignored
=========  ===========  ==============================================

``tready`` is low while the block is in reset, in the first cycles after reset
release until the logic behind the port has left reset, and while
``CTRL.ENABLE`` is 0. Otherwise it is high: the block accepts one point per
clock, sustained, and never withholds ``tready`` for its own bookkeeping. No
point is accepted from the first cycle in which the write response of a write
that clears ``CTRL.ENABLE`` is valid.

Records and statuses
--------------------

The shot tagger turns every accepted point into one record. It looks up the
channel map, assigns a 32-bit shot tag (the number of points accepted since
the last reset or ``CTRL.RESTART``, starting at 0) and a 64-bit timestamp (its
acceptance cycle), and gives the record one status. Timestamps count from
cycle 0, the first rising edge of ``clk_i`` at which the synchronized reset is
released. This is the third rising edge at which ``rst_ni`` is high, and the
same cycle 0 as in the ADC build.

=======  ==================  ===========  =================  ============  ===============
code     status              classified   in the frame       on feedback   counter
=======  ==================  ===========  =================  ============  ===============
0        NORMAL              yes          yes                yes           none
1        DUPLICATE           yes          no                 yes           ``CNT_DUPLICATE``
2        LATE                yes          no                 yes           ``CNT_LATE``
3        OUT_OF_RANGE        yes          no                 yes           ``CNT_OUT_OF_RANGE``
4        UNMAPPED            no           no                 yes, erasure  ``CNT_UNMAPPED``
5        EXTRA               yes          no                 yes           ``CNT_EXTRA``
6        OVERRUN (ADC only)  no           yes, as erasure    yes, erasure  ``CNT_OVERRUN``
=======  ==================  ===========  =================  ============  ===============

A classified record uses the parameter bank chosen for its round (see
`Parameter banks and the swap`_). A LATE or UNMAPPED record near the end of a
swap can be swap-late, as that section defines, and is then not classified
whatever its status. A record that is not classified has LLR 0, hard decision
0, leak flag 0 and its erasure flag set. An UNMAPPED record
still reports the qubit field of its channel's map word and the bank that the
rule gives its round. In the IQ build every record carries the I and Q of its
point, classified or not.

Rounds
------

The tagger is the single authority on which records belong in a frame. It
keeps up to 32 held rounds, of which at most 16 are open.

* The **window base** ``h`` is the oldest round the tagger holds. A round is
  held from when it is opened until it has been closed and handed to the
  assembler. When no round is held, ``h`` is one past the newest round handed
  over. ``CTRL.RESTART`` sets ``h`` to ``ROUND_START`` with no round held, and
  reset sets it to 0.
* A round is **opened** by the first in-range entry that names it or a later
  round. Opening round ``y`` opens every round from the oldest round not yet
  opened up to ``y``. All rounds opened by one entry share its acceptance cycle
  as their opening time.
* A round's **kind** (regular or final) is the ``final`` bit of the first
  record that reaches it while it is open. A round that closes without any
  record is regular.
* The **expected set** of a regular round is every enabled check channel, and
  of a final round every enabled check and data channel. Its size is
  ``CHECK_COUNT`` or ``CHECK_COUNT + DATA_COUNT``.
* A round **closes** when every channel of its expected set has arrived
  (completion), when its timer expires (timeout), or when it is forced out of
  the open window (force-close). Channels of the expected set that have not
  arrived when the round closes become timeout erasures in its frame. They are
  counted in ``CNT_TIMEOUT`` (one per channel) when the round is handed over,
  so a round abandoned by a resynchronisation counts none.
* A round's timer expires no earlier than ``TIMEOUT`` cycles and no later than
  ``TIMEOUT + 24`` cycles after its opening time. An entry accepted inside
  this interval, whether for that round or for a later round that would
  force-close it, may find the round open or closed. The record, the frame
  and the counters then agree with whichever it found. A round that such an
  entry finds closed by its timer has the timeout's closing cycle, and its
  handover follows from that cycle.
* Closed rounds are **handed over** to the assembler in round order, at most
  one per cycle, once every older held round has been handed over. The window
  base advances only with the handovers, so an entry that follows a
  force-close within a few cycles may still be measured against the old base
  and be OUT_OF_RANGE.

Each entry is checked in this order, and the first rule that applies gives
its status. ``d`` is ``diff(round, h)`` at the entry.

1. The channel is disabled in the channel map: UNMAPPED. The entry has no
   effect on the rounds.
2. ``d < 0``: LATE.
3. ``d >= 32``: OUT_OF_RANGE.
4. The entry is in range. If its round is not yet open or closed, the entry
   opens it (and the rounds below it). Every open round ``r`` with
   ``diff(round, r) >= 16`` is then force-closed.
5. The round is closed: DUPLICATE if this channel arrived in it, else LATE.
6. The round is open and regular, and the channel is a data channel: EXTRA. A
   data qubit may be measured in a regular round (for active reset); the
   record reaches the feedback port but not the frame.
7. The channel has already arrived in this round: DUPLICATE.
8. Otherwise NORMAL. The channel is marked arrived, and the round closes if
   its expected set is now complete.

**Resynchronisation.** The tagger keeps at most one pending out-of-range
entry per channel group. In the IQ build every channel belongs to one group,
and in the ADC build each feedline is a group (channels ``8f`` to ``8f + 7``).
The **lead entry** of a trigger is its first mapped entry. In the IQ build each
point is a trigger of its own, so every mapped entry is a lead entry. Mapped
entries act on the pending entries in tagging order, each by the status
that the rules give it (for an entry of an OVERRUN trigger in the ADC build,
the status before it is shown as OVERRUN):

* An OUT_OF_RANGE lead entry with round ``y2`` makes the tagger resynchronise
  when its group has a pending entry with round ``y1``, ``diff(y2, y1)`` is 0
  or 1, and ``d >= 32`` at the entry. Otherwise it becomes the pending entry
  of its group, in place of any older one.
* An OUT_OF_RANGE entry that is not a lead entry changes nothing.
* A mapped entry with any other status clears the pending entries of every
  group. UNMAPPED entries change nothing.
* A resynchronisation, ``CTRL.RESTART`` and reset clear every pending entry.

In the IQ build this is two consecutive OUT_OF_RANGE entries with no mapped
entry between them. On a resynchronisation every held round is abandoned, the
range of rounds from ``h`` to ``y2`` is reported to the assembler as skipped,
and the window restarts empty with ``h = y2 + 1``. For ``R_swap`` the entry
that completes the pair counts as an entry that opens round ``y2``, so a swap
requested next takes ``R_swap = y2 + 1``.
Both entries of the pair keep the status OUT_OF_RANGE. The skipped range
leaves the block inside a gap frame and is counted in ``CNT_SKIPPED_ROUNDS``,
and each resynchronisation is counted in ``CNT_RESYNC``. This recovers from a
link outage of 32 or more rounds, which would otherwise leave every later
round out of range.

**Handover and waiting.** A round's closing cycle ``c`` is the last
acceptance cycle in which an entry for the round would still find it open:
the acceptance cycle of the entry that completes it or force-closes it, and
for a timeout the cycle before the timer's expiry, the expiry being the first
acceptance cycle in which an entry for the round finds it closed (inside the
interval given under Rounds). The round is handed over in cycle
``max(c + 5, p + 1)``, where ``p`` is the cycle of the previous handover or
skip report. A resynchronisation whose second OUT_OF_RANGE entry is accepted
in cycle ``e`` reports its skipped range in cycle ``e + 5`` and abandons every
held round whose handover by this rule would come after ``e + 4``. The window
base ``h`` takes its new value in the handover cycle (in cycle ``e + 4`` after
a resynchronisation), and an entry accepted in cycle ``t`` is measured
against ``h`` as it is in cycle ``t + 3``. A handed-over round, and a skipped
range, counts as waiting in the assembler from exactly 21 cycles after its
handover cycle (the lane latency of 19 cycles plus 2).

Classification
--------------

Parameter set
~~~~~~~~~~~~~

Each channel has 2 or 3 states. For each state ``s`` the bank holds one
128-bit entry, seen by firmware as four 32-bit words.

======  =========  =================================================================
word    bits       field
======  =========  =================================================================
0       [15:0]     ``mu_i``, s16, state mean of I in digitizer units
0       [31:16]    ``mu_q``, s16, state mean of Q
1       [15:0]     ``m11``, s16 mantissa of L[1][1]
1       [31:16]    ``m21``, s16 mantissa of L[2][1]
2       [15:0]     ``m22``, s16 mantissa of L[2][2]
2       [20:16]    ``shift``, u5, shared exponent of the three mantissas
2       [31:21]    channel field A (used in state 0)
3       [19:0]     ``k``, s20, log-determinant and prior term, LSB 2^-10 nat
3       [31:20]    channel field B (used in states 0 and 2)
======  =========  =================================================================

``L`` is the lower Cholesky factor of the state's precision matrix (the inverse
of its covariance), ``P = L L^T``, with ``L[i][j] = m_ij * 2^-(16 + shift)``.
``k`` is ``ln(prior) + ln(L[1][1] * L[2][2]) - ln(2 pi)`` rounded by firmware.

The per-channel fields are stored in spare bits of the state entries.

==================  ===============  =======================================================
field               where            meaning
==================  ===============  =======================================================
``three_states``    state 0, A[0]    1: states 0, 1 and 2 are used; 0: states 0 and 1
``leak_enable``     state 0, A[1]    1: state 2 is a leakage state (needs three_states)
``bit_value[2:0]``  state 0, A[4:2]  bit value of states 0, 1, 2 (bit ``s`` for state ``s``)
``llr_scale``       state 0, B[9:0]  u10, LSB 2^-8 (0 to 3.996)
``leak_threshold``  state 2, B       s12, LSB 2^-4 nat
==================  ===============  =======================================================

Bits of fields A and B that hold no per-channel field, among them all of A in
states 1 and 2 and all of B in state 1, are stored and read back with the rest
of the entry, and the datapath does not use them.

Likelihood
~~~~~~~~~~

For each used state, with ``I`` and ``Q`` from the record, all integer
arithmetic, and ``>>>`` an arithmetic shift right:

#. ``d1 = I - mu_i`` and ``d2 = Q - mu_q`` (s17).
#. ``y1_raw = m11 * d1 + m21 * d2`` and ``y2_raw = m22 * d2`` (s34).
#. ``y = (y_raw + rnd) >>> shift`` with ``rnd = 2^(shift-1)`` for
   ``shift > 0`` and 0 otherwise, saturated to s28. ``y`` has LSB 2^-16.
#. ``sq = y1 * y1 + y2 * y2`` (u56) and ``q_half = (sq + 2^22) >> 23``
   (LSB 2^-10 nat).
#. ``l = k - q_half``, saturated below at ``-2^31``. ``l`` is the state's
   log-likelihood with LSB 2^-10 nat.

LLR and leakage
~~~~~~~~~~~~~~~

``maxstar(a, b) = max(a, b) + C[i]`` with ``i = |a - b| >> 4``, where ``C[i] =
floor(1024 ln(1 + e^(-(i + 0.5)/64)) + 0.5)`` for ``i < 512`` and 0 otherwise.
``C`` is a constant table of 512 entries from 706 down to 0.

The used states are grouped by their bit value. For bit ``b`` the group value
``M_b`` is the state's ``l`` for one state, ``maxstar(l_s, l_t)`` for two
states ``s < t``, and ``maxstar(maxstar(l_0, l_1), l_2)`` for three.

#. ``D = M_0 - M_1``, clamped to ``[-(2^22 - 1), 2^22 - 1]``. An empty group
   makes ``D`` the clamp value of the other sign (``D = 2^22 - 1`` when group 1
   is empty).
#. ``v = D * llr_scale`` (LSB 2^-18 nat).
#. ``LLR = (v + 2^14) >>> 15``, saturated to ``[-127, 127]``. The LLR is an
   s8 with LSB 1/8 nat, so it saturates at plus or minus 15.875. It is never
   -128.
#. ``hard = 1`` exactly when ``LLR < 0``. A positive LLR favours bit 0, and an
   exact tie gives LLR 0 and hard decision 0.
#. ``leak = three_states & leak_enable & (l_2 - maxstar(l_0, l_1) > leak_threshold * 64)``.
   A leaked record keeps its LLR on the feedback port; the assembler treats it
   as an erasure.

Ties in every comparison resolve to the lower state index. The computation is
symmetric in the states of one group, so no other order is visible.

Error budget
~~~~~~~~~~~~

The double-precision model computes ``8 * scale * (logsumexp of bit-0 states
- logsumexp of bit-1 states)`` from the same parameter values read as real
numbers. The fixed-point result must be within one LSB of it wherever its
magnitude is under 15 nat, for 2- and 3-state mixtures with covariance
condition numbers up to 100. The budget, in nats before scaling:

===============================  ==========================  ===========
source                           bound                       for
===============================  ==========================  ===========
rounding of y (LSB 2^-16)        ``|y| * 2^-16`` per state   \|y\| <= 64
rounding of q_half               2^-11 per state
max-star table (step 1/64 nat)   2^-7 + 2^-11 per max-star   two max-stars
sum, three states                0.0135
after scaling by up to 3.996     0.054 nat = 0.43 LSB
final rounding                   0.5 LSB
total                            0.93 LSB
===============================  ==========================  ===========

For a point farther than 64 standard deviations from a state along the
Cholesky axes, the rounding term of ``y`` grows in proportion to ``|y|``. The
accuracy tests draw such points too and hold them to the same one-LSB limit.
A point more than 2,048 standard deviations from every state saturates ``y``
and gives a tie, which is reachable only when a state's deviation is below
about 16 digitizer units.

Feedback port
-------------

``fb_o`` carries one record per accepted point, exactly ``FB_LATENCY`` cycles
after the point's acceptance cycle, whatever the traffic. ``FB_LATENCY`` is a
constant of the build, at most 24 in the IQ build; ``make test`` measures it
on every shot.

==================  ==========  ========================================
field               width       meaning
==================  ==========  ========================================
``valid``           1           one cycle per record
``channel``         8           digitizer channel
``qubit``           8           qubit label from the channel map
``round``           16          round number from the point
``shot``            32          shot tag
``timestamp``       64          acceptance cycle since reset release
``status``          3           record status
``llr``             8           s8 LLR, 0 when not classified
``hard``            1           1 exactly when ``llr < 0``
``leak``            1           leakage declared
``erasure``         1           not classified (UNMAPPED, OVERRUN, swap-late)
``bank``            1           parameter bank used
==================  ==========  ========================================

A record with its erasure flag set carries no decision: its hard decision of
0 does not say that the qubit was found in state 0, and the feedback consumer
must treat the record as a missing measurement. UNMAPPED, OVERRUN and
swap-late records are the causes (see `Parameter banks and the swap`_ for the
last).

Parameter banks and the swap
----------------------------

The parameter set has two banks. The active bank is read by the datapath. The
shadow bank is the other one and is the only bank firmware can reach, through
the parameter window. After reset bank 0 is active.

A swap request (``SWAP.REQUEST``) records ``R_swap``, one past the newest
round opened when the request takes effect, counting an entry that opens a
round in that same cycle. A ``SWAP`` write whose address and data are accepted
in cycle ``A`` takes effect in cycle ``A + 5``, the cycle before its write
response can first be valid. For ``R_swap``, a point accepted in cycle ``t``
opens its rounds in cycle ``t + 3``, so ``R_swap - 1`` is the newest round
opened by points accepted up to cycle ``A + 2``. With no round opened since
the last reset or restart, ``R_swap`` is ``h``.

A record takes its bank in the cycle in which it is measured against the
window base (cycle ``t + 3`` for a point accepted in cycle ``t``), from the
state of that cycle. While a swap is pending, a record whose round ``r`` has
``diff(r, R_swap) < 0`` takes the old bank and every other record takes the
new bank, so the bank is a function of the round alone and no round mixes
parameter sets. With no swap pending, including the cycle in which a request
takes effect, a record takes the active bank. Every record reports the bank it
takes, UNMAPPED records included.

The **round condition** of a pending swap holds from the first cycle in which
``diff(h, R_swap) >= 0`` until the swap completes. It is kept once it holds,
whatever ``h`` does after, so a resynchronisation that moves ``h`` by more
than half the round range cannot undo it. It first holds only once every
round below ``R_swap`` has been handed over or abandoned. A record that takes
its bank while the condition holds, and whose round is below ``R_swap``, is
**swap-late**. Such a record is LATE (or UNMAPPED, or OUT_OF_RANGE after a
long resynchronisation) and fills no frame position. A swap-late record:

* is not classified and reads no bank: LLR 0, hard decision 0, leak flag 0
  and its erasure flag set, on the feedback port and in the statistics;
* keeps its status, its counter (``CNT_LATE``, ``CNT_UNMAPPED`` or
  ``CNT_OUT_OF_RANGE``) and its effect on the rounds (an OUT_OF_RANGE one
  counts toward a resynchronisation like any other), and reports the old
  bank;
* is not labelled, so the statistics treat it as every record that is not
  classified: it updates neither the moments nor the histogram, is not
  counted in ``CNT_STAT_SKIPPED``, and is stored by a running capture like any
  record.

The swap completes, and the old bank becomes the shadow bank, in the first
cycle in which the round condition holds and no classified record takes or
reads the old bank. A new request or ``CTRL.RESTART`` clears the condition. A classified record reads its bank in the cycle after it
takes it. Let ``X`` be the first cycle after the one in which the request
takes effect in which the condition holds. From ``X`` on, records of rounds
below ``R_swap`` are swap-late and read nothing, so the swap completes in
``X``, or in ``X + 1`` when a record that took the old bank in ``X - 1``
reads it in ``X``, whatever the input. In the cycle in which the request
takes effect the swap completes only when no round has been opened since the
last reset or restart (counting an entry of that cycle) and no classified
record takes or reads the old bank in that cycle. ``STATUS.ACTIVE_BANK`` shows
the new bank from the cycle after completion. ``STATUS.SWAP_PENDING``, which a
read of ``SWAP`` also returns, is 1 from the cycle after the request takes
effect through the cycle in which the swap completes, and stays 0 for a swap
that completes at once.

``CTRL.RESTART`` completes a pending swap. It is accepted only while the block
is drained, when no record is left to read a bank. A resynchronisation moves
``h`` in cycle ``e + 4`` (see `Rounds`_), and the round condition is tested
with that value from then on. While a swap is pending, reads and writes of the
parameter window and a second swap request are refused with SLVERR, change
nothing, and are counted in ``CNT_REFUSED``. Both banks can be read by the
datapath then, and each bank is a single-port memory.

The rule gives these properties, which hold in both builds:

* While a swap is pending, the bank that a record reports and reads is a
  function of its round alone. No record of a round below ``R_swap`` reads
  the new bank, and none at or above it reads the old bank. In the ADC build
  this holds for the records of triggers accepted after the request took
  effect (see `The swap in the ADC build`_).
* Every record that fills a frame position of one round reads one bank.
* Firmware never reaches the active bank, nor a bank that a record or (in the
  ADC build) a window is still to read.
* Once the round condition holds, the swap completes within the bound of its
  build: one cycle in the IQ build (two when the condition already held when
  the request took effect), and the bound of `The swap in the ADC build`_.

Detector frames
---------------

Round buffer
~~~~~~~~~~~~

The assembler keeps 128 round slots of 256 frame positions, used in round
order. The tagger numbers the slots: consecutive rounds take consecutive
slots modulo 128, and after a resynchronisation the first new round takes
the slot of the first skipped round, so a skipped range takes no slot however
far the round number jumps.
Records of the abandoned rounds reach those slots before any record of the new
rounds, whose arrival masks hide them. The rounds in use then span at most
about 86 slots. A NORMAL or OVERRUN record writes its entry at its frame
position in its round's slot. A frame position is the channel's check index for a check channel and
``CHECK_COUNT`` plus its data index for a data channel. Each closed round
arrives from the tagger with its kind and its arrival mask; positions that did
not arrive become timeout erasures.

A round becomes **waiting** once it has been handed over and every record
that the tagger counted for it has reached its slot. Waiting rounds are
emitted strictly in round order. While more than ``DEPTH`` rounds are waiting
(not counting the round being emitted), the oldest waiting round is dropped
whole and its slot released. Dropped and skipped rounds form one contiguous
range behind the last frame written. A gap frame naming that range is written
before the next frame, or as soon as the output has room when no frame is
ready. Counters: ``CNT_FRAMES``, ``CNT_GAP_FRAMES``, ``CNT_DROPPED_ROUNDS``.

A waiting round leaves within a bound while ``m_axis_det`` is ready in every
cycle. Let ``O`` be the depth of the frame output FIFO in beats (the
configuration's value). A waiting round at the head of the queue is written
or dropped within ``O + 12`` cycles, which covers the credits of its frame
and of a pending gap frame coming back through the emitter and the output
stage. A skipped range or a dropped round at the head leaves in one cycle,
merged into the pending gap. A round stays at the head only while at most
``DEPTH`` rounds are waiting, so of the rounds from the head to a given
round, only the last ``DEPTH`` can stay there. A waiting round with every
round ahead of it waiting therefore leaves within ``31 + DEPTH * (O + 12)``
cycles of becoming waiting, because at most 30 entries of the queue are
ahead of it. With ``O`` = 128 and ``DEPTH`` = 16 this is 2,271 cycles.

A record that reaches the assembler for a round that has already been emitted,
dropped or skipped is discarded and counted in ``CNT_DISCARDED``. The rounds
that are kept run, in queue order, from the next round to emit to the end of
the newest handover and 64 rounds beyond it, which covers every round the
tagger can still hold. The distance is taken as an unsigned 16-bit difference,
so it follows a resynchronisation that moves the round number by half the
round range or more. Once 2^16 or more rounds are in flight, which several
long resynchronisations behind a stalled decoder can bring about, that range
no longer holds every pending round. A record of the round that owns its
slot, from the round's handover until it leaves the queue, is therefore
always kept, so a record of a round that has not been emitted is kept
however far the round number has moved. Records of abandoned rounds are
written and then hidden, as above, and are not counted. While 2^16 or more
rounds are in flight, such a record can instead lie outside the range, and it
is then discarded and counted, unless it carries the number of the round that
owns its slot, when it is written and hidden and not counted. The queue of
waiting rounds and skipped ranges holds 32 entries. When repeated
resynchronisations fill 31 of them behind a stalled decoder, the oldest
waiting round is dropped as under the DEPTH rule. The IQ build drops only
waiting rounds, whose counted records have all reached their slot, so no
record of a dropped round is still on its way (the boundary of `Frames in the
ADC build`_ cannot arise).

A gap frame names its range by its first and last round and also carries
the number of rounds in it, because several long resynchronisations behind a
stalled decoder can merge into a range of 2^15 rounds or more, which serial
arithmetic cannot read. The count is the sum of the dropped rounds and the
skipped rounds merged into the range, and it saturates at 65,535.

The rule means that with ``m_axis_det`` ready every cycle, no round is dropped
at one point per clock for any ``CHECK_COUNT`` from 1 to 256. A burst of
timed-out rounds that the output link cannot carry as fast as they close is
dropped like a stalled decoder.

Entries
~~~~~~~

An entry is 16 bits: ``[7:0]`` an s8 value, ``[8]`` erasure, ``[9]`` leak,
``[15:10]`` zero. A measurement is erased when it is a timeout erasure, an
OVERRUN record or a leaked record. An erased measurement has value 0.

* A check's detector value is ``boxplus(cur, prev)``, where ``cur`` is this
  round's measurement at the check's position and ``prev`` the value stored
  for it by the previous frame. Its erasure bit is set when either is erased
  (the value is then 0), and its leak bit is ``cur``'s leak flag. The
  measurement is then stored as the new ``prev``, erased if erased.
* A data entry (final frames only) is the measurement itself.
* After reset, ``CTRL.RESTART``, a gap frame and every final frame, every
  stored ``prev`` is erased, so the next frame's detectors are all 0 with the
  erasure bit set.

``boxplus(a, b)`` on s8 values in LSB units of 1/8 nat:
``m = min(|a|, |b|)``, ``s`` the exclusive or of ``a < 0`` and ``b < 0``,
``v = (s ? -m : m) + T[|a + b|] - T[|a - b|]``, saturated to
``[-127, 127]``. ``T[x] = floor(8 ln(1 + e^(-x/8)) + 0.5)`` for ``x`` from 0
to 254 (6 at 0, and 0 from 22 on). A positive detector value means no event.

Frame format
~~~~~~~~~~~~

Frames leave on ``m_axis_det`` with ``tlast`` on their last beat and no idle
beat between frames while frames are queued. A frame of N entries takes
``ceil((N + 2) / 4)`` beats. Beat 0 holds the header in ``[31:0]`` and entries
0 and 1 in ``[47:32]`` and ``[63:48]``. Beat ``k`` from 1 on holds entries
``4k - 2`` to ``4k + 1``, the lowest in ``[15:0]``. Unused entry places are 0.

============  =============  ===========================================================
header bits   field          meaning
============  =============  ===========================================================
[1:0]         kind           0 detector frame, 1 final frame, 2 gap frame
[10:2]        count          N, the number of entries
[15:11]       reserved       0
[31:16]       round          round number (first dropped round for a gap frame)
============  =============  ===========================================================

* A detector frame has ``N = CHECK_COUNT`` detector entries in check-index
  order.
* A final frame has ``N = CHECK_COUNT + DATA_COUNT``: the detectors, then the
  data channels' measurements in data-index order.
* A gap frame is one beat with ``N = 0``, the first skipped or dropped round
  in the header, the last one in ``[47:32]`` and the number of rounds in the
  range in ``[63:48]``.

Register map
------------

AXI4-Lite with 32-bit data and 16-bit byte addresses. One transaction is
served at a time; when a write (address and data both present) and a read
are waiting in the same cycle, the write is served first. A write with
``w_strb`` other than ``4'b1111``, or to an address not listed, or to a
read-only register, is refused with SLVERR and changes nothing. An address
that is not a multiple of 4 is not listed. A read of an address not listed,
and every refused read, returns 0 with SLVERR. ``CNT_REFUSED`` counts a static
write refused while not drained, a parameter-window access refused while a
swap is pending, a swap request refused while pending, and the statistics
refusals counted under `Calibration statistics`_. A ``CTRL.RESTART`` refused
because the block is not drained and a ``CTRL.ENABLE`` refused for the channel
map (see `Channel map`_) are not counted. A bad strobe or address, a
``TIMEOUT`` of 0, a ``DEPTH`` outside 1 to 16 and a parameter-window state of 3
are checked first and are not counted. A channel-map index collision is
checked only for a map write that is otherwise allowed.
Reserved bits are not stored and read as 0. "Static" registers may only be
written while ``STATUS.DRAINED`` is 1; other writes to them are refused with
SLVERR and counted in ``CNT_REFUSED``.

==========  =======================  ======  =======================================================
address     name                     access  fields
==========  =======================  ======  =======================================================
0x0000      ``ID``                   RO      0x5A515244
0x0004      ``BUILD``                RO      [7:0] build (0 IQ, 1 ADC), [15:8] lanes, [31:16] channels
0x0008      ``CTRL``                 RW      [0] ENABLE; [1] RESTART (write 1, reads 0);
                                             [2] CLEAR_COUNTERS (write 1, reads 0)
0x000C      ``STATUS``               RO      [0] ENABLED, [1] DRAINED, [2] SWAP_PENDING,
                                             [3] ACTIVE_BANK
0x0010      ``SWAP``                 RW      [0] REQUEST (write 1; reads SWAP_PENDING)
0x0014      ``R_SWAP``               RO      [15:0] R_swap of the last accepted request; reset 0
0x0018      ``ROUND_START``          static  [15:0]; reset 0
0x001C      ``TIMEOUT``              static  [23:0] cycles, 1 to 2^24 - 1 (0 refused); reset 0x10000
0x0020      ``DEPTH``                static  [4:0] 1 to 16 (others refused); reset 16
0x0024      ``MAP_COUNTS``           RO      [8:0] CHECK_COUNT, [24:16] DATA_COUNT
0x0028      ``WINDOW``               RO      [15:0] window base h, [31:16] next round to emit
0x002C      ``FB_LATENCY``           RO      [7:0] feedback latency in cycles
0x0030      ``VERSION``              RO      [7:0] MINOR, [15:8] MAJOR; reads 0x0000_0100 (release 1.0)
0x0040      ``CNT_DUPLICATE``        RO      records with status DUPLICATE
0x0044      ``CNT_LATE``             RO      LATE
0x0048      ``CNT_OUT_OF_RANGE``     RO      OUT_OF_RANGE
0x004C      ``CNT_UNMAPPED``         RO      UNMAPPED
0x0050      ``CNT_EXTRA``            RO      EXTRA
0x0054      ``CNT_OVERRUN``          RO      OVERRUN
0x0058      ``CNT_TIMEOUT``          RO      timeout erasures
0x005C      ``CNT_LEAK``             RO      classified records with the leak flag
0x0060      ``CNT_RESYNC``           RO      resynchronisations
0x0064      ``CNT_SKIPPED_ROUNDS``   RO      rounds skipped by resynchronisation
0x0068      ``CNT_FRAMES``           RO      detector and final frames written
0x006C      ``CNT_GAP_FRAMES``       RO      gap frames written
0x0070      ``CNT_DROPPED_ROUNDS``   RO      rounds dropped by the DEPTH rule
0x0074      ``CNT_DISCARDED``        RO      records discarded by the assembler
0x0078      ``CNT_REFUSED``          RO      refused static writes, parameter accesses, swaps and
                                             statistics accesses
0x007C      ``CNT_SWAPS``            RO      completed swaps
0x0080      ``CNT_STAT_OVERFLOW``    RO      records that saturated a moment field or a histogram bin
0x0084      ``CNT_STAT_SKIPPED``     RO      labelled records the moments skipped (frozen, clearing)
0x0100      ``STATS_CTRL``           RW      [0] FREEZE; [1] CLEAR_MOMENTS, [2] CLEAR_HIST (write 1,
                                             read 0)
0x0104      ``STATS_STATUS``         RO      [0] CLEARING_MOMENTS, [1] CLEARING_HIST, [2] FROZEN (FREEZE)
0x0108      ``HIST_SELECT``          RW      [7:0] CHANNEL, [9:8] STATE (3 any); frozen only
0x010C      ``HIST_OFFSET``          RW      [15:0] OFFSET_I, [31:16] OFFSET_Q (s16); frozen only
0x0110      ``HIST_SHIFT``           RW      [3:0] SHIFT_I, [11:8] SHIFT_Q; frozen only
0x0114      ``CAPTURE_CTRL``         RW      [0] ARM (write 1, reads 0), [1] FILTER, [15:8] CHANNEL
0x0118      ``CAPTURE_STATUS``       RO      [10:0] records stored, [16] RUNNING
0x0120      ``MOMENT_SELECT``        RW      [7:0] channel, [9:8] state (3 refused); frozen only,
                                             a write loads the snapshot
0x0140      ``MOMENT[12]``           RO      snapshot words at 0x0140 + 4i
0x0400      ``CHANNEL_MAP[256]``     static  one word per channel at 0x0400 + 4c, see below
0x4000      ``PARAM``                shadow  channel c, state s, word w at 0x4000 + 64c + 16s + 4w
0x8000      ``HIST[4096]``           RO      bin at 0x8000 + 4 * bin; frozen only
0xC000      ``CAPTURE[1024]``        RO      record n, word w at 0xC000 + 16n + 4w; not while running
==========  =======================  ======  =======================================================

Counters are 32 bits and wrap. ``CTRL.CLEAR_COUNTERS`` clears them all; an
increment in the same cycle as the clear is lost.

**Counter clear.** A ``CTRL`` write with ``CLEAR_COUNTERS`` set, whose
address and data are accepted in cycle ``A`` (the ``aw`` and ``w``
handshakes share a cycle) and which is not refused, clears every counter in
cycle ``A + 5``, the cycle before its write response can first be valid
(``A + 6``). With ``e`` and ``D`` as in the counter timing below, every
counter then counts exactly the events with ``e + D >= A + 5``: the
increments of events with ``e + D = A + 4`` fall in the cycle of the clear and
are lost, and those of earlier events are cleared. A refused ``CTRL`` write
clears nothing.

**Counter timing.** A read whose address is accepted in cycle ``R`` returns
the registers and counters as they are in cycle ``R + 2``; a counter read's
response is valid from ``R + 4``. A counter read counts exactly the events
with ``A + 5 <= e + D <= R``, where ``e`` is the cycle in which the event is
seen at a port, ``D`` is the counter's delay below and ``A`` is the
acceptance cycle of the last clear (no lower limit since reset):

========================  ================================================================  ===
counter                   event cycle ``e``                                                 D
========================  ================================================================  ===
``CNT_DUPLICATE``         acceptance of the record's point                                  4
``CNT_LATE``              acceptance of the record's point                                  4
``CNT_OUT_OF_RANGE``      acceptance of the record's point                                  4
``CNT_UNMAPPED``          acceptance of the record's point                                  4
``CNT_EXTRA``             acceptance of the record's point                                  4
``CNT_OVERRUN``           none in the IQ build, which never counts it                       \-
``CNT_TIMEOUT``           the round's handover cycle, for all its timeout erasures          0
``CNT_LEAK``              acceptance of the record's point (its feedback record             23
                          follows at ``e + 24``)
``CNT_RESYNC``            acceptance of the second OUT_OF_RANGE entry                       5
``CNT_SKIPPED_ROUNDS``    acceptance of the second OUT_OF_RANGE entry                       5
``CNT_FRAMES``            the cycle in which the frame's last beat enters the               1
                          128-beat output
``CNT_GAP_FRAMES``        the cycle in which the gap frame's beat enters the output         1
``CNT_DROPPED_ROUNDS``    the cycle in which the round is dropped                           1
``CNT_DISCARDED``         acceptance of the discarded record's point                        25
``CNT_REFUSED``           acceptance of the refused access's address (``aw`` or             3
                          ``ar`` handshake), so before its response
``CNT_SWAPS``             the first cycle in which ``STATUS.ACTIVE_BANK`` holds the         0
                          new bank; ``A + 6`` for a swap that completes at once on
                          its ``SWAP`` write, or on a restart, accepted in cycle ``A``
``CNT_STAT_OVERFLOW``     the feedback cycle of the saturating record                       at most 16
``CNT_STAT_SKIPPED``      the feedback cycle of the skipped record                          at most 16
========================  ================================================================  ===

A beat that enters the output in cycle ``e`` is transferred on
``m_axis_det`` in cycle ``e + 2`` or later, in ``e + 2`` when no beat is
ahead of it and ``tready`` is high. A frame whose last beat is transferred in
cycle ``L`` is therefore counted by every read accepted from ``L - 1`` on,
and earlier by as many cycles as that beat waited in the output; the beats of
counted frames not yet transferred never exceed 128. A dropped round is
counted by every read accepted from ``L - 10`` on, where ``L`` is the
transfer cycle of the gap frame that names it.

Channel map
~~~~~~~~~~~

========  =========  =============================================
bits      field      meaning
========  =========  =============================================
[7:0]     qubit      qubit label, reported on the feedback port
[15:8]    index      check index (role 0) or data index (role 1)
[16]      role       0 check, 1 data
[31]      enable     channel enabled
========  =========  =============================================

Reset value 0 (disabled). ``CHECK_COUNT`` and ``DATA_COUNT`` count the enabled
channels of each role. A write that would give an enabled channel an index
already used by another enabled channel of the same role is refused. Setting
``CTRL.ENABLE`` is refused with SLVERR (and ENABLE stays 0) unless
``CHECK_COUNT >= 1`` and the check indices are exactly 0 to
``CHECK_COUNT - 1`` and the data indices exactly 0 to ``DATA_COUNT - 1``.

Parameter window
~~~~~~~~~~~~~~~~

Words 0 to 2 of an entry are held in a staging register when written. A write
of word 3 writes the whole 128-bit entry of that channel and state into the
shadow bank, with words 0 to 2 from the last writes to words 0, 1 and 2 (of
any entry). A read returns the shadow bank's word. State 3 is refused.

Control, drain and restart
--------------------------

After reset ``CTRL.ENABLE`` is 0 and the window base is 0. Firmware writes the
static registers and the shadow parameters, requests a swap, writes
``ROUND_START``, restarts the round state and sets ``CTRL.ENABLE``.

Clearing ``CTRL.ENABLE`` stops accepting points. The lane empties, held rounds
close by completion or timeout, and the assembler emits or drops every round
handed to it. ``STATUS.DRAINED`` is 1 when ``CTRL.ENABLE`` is 0 and no record
is in the lane, no round is held by the tagger, none is waiting in the
assembler and no frame is being written. Frames already in the output FIFO do
not hold it off.

``CTRL.RESTART`` is accepted only while ``STATUS.DRAINED`` is 1 (otherwise
SLVERR). It sets the window base and the next round to emit to
``ROUND_START``, clears the shot tag, erases every stored ``prev``, clears the
newest-opened round and every pending out-of-range entry of a
resynchronisation, and completes a pending swap. A write of 1 to both
``ENABLE`` and ``RESTART`` restarts first, then enables.

Requests that meet
------------------

===============================================  =====================================================
case                                             outcome
===============================================  =====================================================
AXI4-Lite read and write waiting in one cycle    the write is served first
swap request in the same cycle as an entry       the entry counts toward ``R_swap`` and uses the old bank
record below ``R_swap`` while a swap is pending  the old bank before the round condition holds; from then
                                                 until completion swap-late, not classified
swap pending and ``CTRL.RESTART``                the restart completes the swap
swap pending and a resynchronisation             the round condition is tested with the new ``h``, and
                                                 once it holds it is kept
swap request while pending                       SLVERR, counted, nothing changes
parameter window access while a swap is pending  SLVERR, counted, nothing changes
static write while not drained                   SLVERR, counted, nothing changes
timeout and an entry for the same round          either order, within the timeout interval above
counter clear and increment in one cycle         the clear wins
statistics read while not frozen or clearing     SLVERR, counted, nothing changes
clear request while that clear runs              SLVERR, counted, nothing changes
histogram setting written while not frozen       SLVERR, counted, nothing changes
capture read while a capture runs                SLVERR, counted
arm while a capture runs                         the capture restarts empty
records of one moment entry or bin back to back  every one is counted
``OUT_OF_STEP`` clear and set of one bit (ADC)   the set wins
record update and firmware read of one entry     cannot happen: reads are served only while frozen
record and emitter on one slot                   cannot happen: slots are used in round order and span
                                                 at most 128 rounds in use
===============================================  =====================================================

Reset
-----

The block has one clock domain and one reset. While ``rst_ni`` is low, and
until the synchronized release reaches the logic behind each port, no port
accepts a transfer: ``tready`` on ``s_axis_iq``, ``aw_ready``, ``w_ready`` and
``ar_ready`` are low, and ``fb_o.valid``, ``m_axis_det.tvalid``,
``b_valid`` and ``r_valid`` are low. Reset in mid-traffic discards every point
in the lane, every held round and every queued frame, including a frame
partly sent. After reset every register has its reset value and the parameter
banks hold unknown data until firmware writes them.

Calibration statistics
----------------------

The statistics unit watches the classified record stream, the records that
also reach the feedback port. It keeps moments per channel and prepared
state, a histogram of one selected channel, and a capture buffer of raw
records. Firmware freezes the moments and the histogram to read them, clears
them, and arms the capture.

A record is **labelled** when it is classified (every status but UNMAPPED and
OVERRUN, and not swap-late) and its prepared label is 0, 1 or 2. Only labelled records update the
moments and the histogram, because only they carry an I and Q from a real
measurement with a known state. Timeout erasures are not records and never
reach the unit.

Moments
~~~~~~~

For every channel ``c`` and prepared state ``s`` from 0 to 2 the unit keeps six
48-bit accumulators, updated by every labelled record of that channel and
label while the moments are neither frozen nor being cleared:

=====  ===========  =====  ================================
field  name         type   update
=====  ===========  =====  ================================
0      COUNT        u48    ``+ 1``
1      SUM_I        s48    ``+ I``
2      SUM_Q        s48    ``+ Q``
3      SUM_II       u48    ``+ I * I``
4      SUM_QQ       u48    ``+ Q * Q``
5      SUM_IQ       s48    ``+ I * Q``
=====  ===========  =====  ================================

Each field saturates at the end of its range (``2^48 - 1`` unsigned,
``-2^47`` and ``2^47 - 1`` signed) instead of wrapping. A record whose update
saturates at least one field of its entry adds one to ``CNT_STAT_OVERFLOW``:
the exact sum of that field lies outside its range. A record that adds 0 to a
field at its limit does not count, and one that adds to a field at its limit
does. A record that saturates a moment field and a bin counts
once.
Records of one channel and state may follow each other on every clock, and
every one of them is counted.

Histogram
~~~~~~~~~

The histogram has 64 x 64 bins of u32. It takes the labelled records of the
channel ``HIST_SELECT.CHANNEL`` whose label equals ``HIST_SELECT.STATE``, or
of any label when ``HIST_SELECT.STATE`` is 3, while it is neither frozen nor
being cleared. A record adds one to bin ``64 * y + x`` with

    x = clamp((I - OFFSET_I) >>> SHIFT_I, 0, 63)
    y = clamp((Q - OFFSET_Q) >>> SHIFT_Q, 0, 63)

where the difference is taken in s17. A bin saturates at ``2^32 - 1``, and a
record that finds its bin saturated adds one to ``CNT_STAT_OVERFLOW``. The
selected channel may receive a record on every clock, and every one is
counted.

Freeze and clear
~~~~~~~~~~~~~~~~

``STATS_CTRL.FREEZE`` stops both the moments and the histogram. A labelled
record that the moments would have taken, but which arrives while they are
frozen or being cleared, adds one to ``CNT_STAT_SKIPPED``; the histogram keeps
no count of its own.

``STATS_CTRL.CLEAR_MOMENTS`` and ``STATS_CTRL.CLEAR_HIST`` start a clear,
which writes one entry or bin per cycle and takes ``E`` cycles, the number of
moment entries (3 per channel) or of histogram bins (4,096). ``STATS_STATUS``
shows each clear while it runs. A clear request while that clear is running
is refused with SLVERR and counted in ``CNT_REFUSED``, and the whole write then
changes nothing, ``FREEZE`` and the other clear bit included. A clear runs whether
or not the statistics are frozen. Reset starts both clears, so the moments
and the histogram are zero once ``STATS_STATUS`` shows no clear running. The
clears started by reset end at most ``E + 16`` cycles after reset release, and
a record that arrives while one runs is skipped as under any clear.

A write to ``STATS_CTRL`` or ``CAPTURE_CTRL`` applies to exactly the records
whose feedback cycle (the cycle in which ``fb_o.valid`` is high for them) is
later than the first cycle ``B`` in which the write's ``b_valid`` is high. This
holds for every field of these registers, ``FILTER`` and ``CHANNEL`` of a
capture included. A clear written in this way skips exactly the records whose
feedback cycle ``t`` satisfies ``B < t <= B + E``.

Reading
~~~~~~~

Firmware reads the moments and the histogram only while they are frozen and no
clear of them is running, so every read sees a consistent set. Otherwise the
access is refused with SLVERR and counted in ``CNT_REFUSED``. A write to
``MOMENT_SELECT`` copies the entry of one channel and state into twelve
snapshot words, ``MOMENT[2f]`` holding bits ``[31:0]`` of field ``f`` and
``MOMENT[2f + 1]`` bits ``[47:32]``, sign-extended for the signed fields and
zero-extended for the others. The snapshot is valid once the write's response
has been sent. The histogram bins are read directly at ``HIST[64 * y + x]``.
``HIST_SELECT``, ``HIST_OFFSET`` and ``HIST_SHIFT`` may be written only while
``FREEZE`` is set (a histogram clear may be running), and are otherwise refused (SLVERR, counted). The
snapshot words ``MOMENT[i]`` can always be read. A ``MOMENT_SELECT`` write with
state 3, or with a channel past the build's last (32 or more in the ADC
build), is refused with SLVERR before any other check and is not counted.
Every statistics register resets to 0, so after reset nothing is frozen and
the histogram takes channel 0, state 0.

Capture buffer
~~~~~~~~~~~~~~

Writing 1 to ``CAPTURE_CTRL.ARM`` empties the capture buffer and starts a
capture, which stores every record of the stream (whatever its status), or
only those of channel ``CAPTURE_CTRL.CHANNEL`` when ``CAPTURE_CTRL.FILTER`` is
set, in arrival order, until 1,024 are stored. The capture then stops and
holds its records until the next arm. Arming while a capture runs restarts it.
``CAPTURE_STATUS`` gives the number stored and whether the capture is running.
A stored record is counted from its feedback cycle in the IQ build, and from
the cycle after it leaves the merge in the ADC build. Note that a
``CAPTURE_STATUS`` read whose address is accepted in cycle ``R`` returns the
state of cycle ``R + 3``, not ``R + 2`` as for the counters.
Record ``n`` is read at ``CAPTURE[n]`` as four words:

=====  ================================================================================
word   bits
=====  ================================================================================
0      ``[15:0]`` I, ``[31:16]`` Q
1      ``[7:0]`` channel, ``[23:8]`` round, ``[25:24]`` prepared, ``[28:26]`` status,
       ``[29]`` hard, ``[30]`` leak, ``[31]`` erasure
2      ``[7:0]`` LLR, ``[8]`` bank, ``[31:9]`` 0
3      timestamp ``[31:0]``
=====  ================================================================================

Reads of the capture buffer are refused (SLVERR, counted in ``CNT_REFUSED``)
while a capture is running. Records past the number stored read as unknown
data.

ADC build
---------

The ADC build (``zq_adc_top``) replaces the input stream with four feedlines
of four 14-bit samples per clock and a trigger port per feedline, and it runs
four classifier lanes, one per feedline. Each trigger yields one record for
each tone in its mask, on channel ``8f + t`` for tone ``t`` of feedline ``f``.
The rules above for rounds, banks, frames, statistics and registers apply to
the ADC build, except where the sections below say otherwise. The front end of
one feedline is specified first at its own ports, then the build as a whole.

ADC front end
~~~~~~~~~~~~~

Each feedline has a front end of its own, ``zq_adc_feedline``, which the ADC
top instantiates four times. It takes the feedline's samples and triggers and
gives, for every window, one integrated IQ point per tone. Its four units are
the sample ingress, the NCO and mixer bank, the decimating integrator and the
kernel filter. This section specifies the feedline at its own ports, which is
where its testbench drives it.

Samples and triggers
^^^^^^^^^^^^^^^^^^^^

The feedline counts clock cycles from its reset release: cycle 0 is the first
rising edge of ``clk_i`` at which ``rst_ni`` is high, and the word sampled from
``adc_i`` at cycle ``c`` holds samples ``4c`` to ``4c + 3``, lane 0 first.
Samples are s14 and there is no valid or backpressure on ``adc_i``.

A trigger is accepted at the rising edge at which ``trig_valid_i`` and
``trig_ready_o`` are both high. A trigger may be withdrawn or changed until it
is accepted, and only the trigger offered in the accepting cycle counts. A
trigger accepted at cycle ``c`` names sample ``4c + lane``, and its window
starts ``ALIGN`` samples later, at

    S = 4c + lane + ALIGN

The window holds ``W = B * D`` samples, ``S`` to ``S + W - 1``, in ``B``
boxcars of ``D`` samples. Boxcar ``k`` holds samples ``S + kD`` to
``S + kD + D - 1``.

============  ======  =========================================
setting       width   range
============  ======  =========================================
``D``         u7      4 to 64
``B``         u11     1 to 1,200, with ``W = B * D`` 240 to 4,800
``ALIGN``     u5      0 to 31 samples
``K``         u9      1 to 256 kernel taps (banked)
``SHIFT[t]``  u6      0 to 47, output shift of tone ``t`` (banked)
``FREQ[t]``   u32     phase step per sample, 2^-32 cycle
``PHASE[t]``  u32     phase at the window's first sample, 2^-32 cycle
============  ======  =========================================

``D``, ``B``, ``ALIGN``, ``FREQ`` and ``PHASE`` are static: they change only
while the feedline is idle (``busy_o`` low) and ``enable_i`` is low, and the
feedline may assume so. ``K`` and ``SHIFT`` are held for both banks, and a
window uses its trigger's bank for its whole length.

A trigger is **OVERRUN** when its window would start before the previous
window ends, that is ``S < E``, where ``E`` is one past the last sample of the
latest window since reset (0 after reset), or when ``trig_swap_late_i`` is
high in its acceptance cycle (a swap-late trigger, see `The swap in the ADC
build`_). An OVERRUN trigger has no window and leaves ``E`` as it was. ``S = E`` (zero gap) is legal, and so is any gap.
Because a window lasts at least 60 cycles and ``ALIGN`` is under 8 cycles, at
most one window waits to start while another runs.

``trig_ready_o`` is low in reset and at cycle 0. From cycle 1 on it is high
unless ``enable_i`` is low in that cycle or the trigger queue is full, and it
does not depend on ``trig_valid_i``. A trigger held
by a low ready names the word of the cycle in which it is finally accepted.
Every accepted trigger, OVERRUN or not, enters the trigger queue (``ZqTrigQueueDepth``
entries, first in first out) and leaves it on the ``entry`` stream, valid and
ready, no earlier than the cycle after its acceptance:

=================  ========  =====================================================
field              width     meaning
=================  ========  =====================================================
``trig``           29        the trigger as accepted (``zq_trigger_t``)
``timestamp``      u64       ``S``, also for an OVERRUN trigger
``overrun``        1         OVERRUN
``bank``           1         ``trig_bank_i`` in the acceptance cycle
``swap_late``      1         ``trig_swap_late_i`` in the acceptance cycle
``out_of_range``   1         ``trig_out_of_range_i`` in the acceptance cycle
=================  ========  =====================================================

``trig_bank_i`` is the bank that the epoch controller chooses for the trigger
offered in the same cycle; the feedline samples it on acceptance.

NCO and mixer
^^^^^^^^^^^^^

Sample ``S + n`` of a window (``0 <= n < W``) is mixed with tone ``t`` at the
phase ``p = PHASE[t] + n * FREQ[t]`` modulo 2^32. Phases outside windows are
not specified. With ``QW[j] = round(32767 * sin((j + 0.5) * pi / 512))`` for
``j`` from 0 to 255 (a constant table, 101 to 32767), all integer arithmetic
and ``>>>`` an arithmetic shift right:

#. ``j = p[29:22]`` and ``u = p[21:10] - 2048`` (s12).
#. ``d = (u * 25736 + 2^13) >>> 14`` (s13, the phase offset from the table
   point in 2^-20 rad).
#. ``s = QW[j]`` and ``c = QW[255 - j]``.
#. ``sq = s + ((d * c + 2^19) >>> 20)`` and ``cq = c - ((d * s + 2^19) >>> 20)``.
#. By the quadrant ``p[31:30]``: 0 gives ``(sin, cos) = (sq, cq)``, 1 gives
   ``(cq, -sq)``, 2 gives ``(-sq, -cq)`` and 3 gives ``(-cq, sq)``, each then
   clamped to ``[-32767, 32767]``.
#. For the sample ``x`` (s14), the mixed sample is
   ``mi = (x * cos + 2^12) >>> 13`` and ``mq = (x * (-sin) + 2^12) >>> 13``
   (s16 each), so the tone is moved to 0 Hz.

Spurs of ``cos + j sin`` over a long run at a fixed ``FREQ`` are at least
84 dB below the tone, for every ``FREQ``.

Integrator and kernel
^^^^^^^^^^^^^^^^^^^^^

The boxcar sum ``b_k`` of tone ``t`` is the sum of ``mi`` and of ``mq`` over
the samples of boxcar ``k`` (s22 each). No sample outside the window is
counted, and none is counted twice, whatever the start lane and the gap to the
next window.

The kernel of each bank holds 256 complex taps per tone, ``w_j = wi + j wq``
(s16 each). The window's point of tone ``t`` is the exact complex sum

    A = sum over k from 0 to B - 1 of b_k * w_min(k, K - 1)

with ``Re(b w) = bi wi - bq wq`` and ``Im(b w) = bi wq + bq wi``. ``A`` fits in
s48 for every legal setting. With ``s = SHIFT[t]`` of the window's bank, the
point is ``I = sat((Re A + r) >>> s)`` and ``Q = sat((Im A + r) >>> s)``, where
``r = 2^(s-1)`` for ``s > 0`` and 0 for ``s = 0``, and ``sat`` clamps to
``[-32768, 32767]``.

Results
^^^^^^^

Every window gives exactly one result: ``res_valid_o`` high for one cycle with
``res_o`` (``zq_window_result_t``) holding the I and Q of all eight tones and
the window's bank. It comes exactly ``ZqFeLatency`` cycles (a package constant,
at most 16) after the cycle at which the window's last sample was sampled from
``adc_i``. Results leave in window order, and the n-th result belongs to the
n-th accepted trigger that was not OVERRUN, so a consumer matches them with
the ``entry`` stream by order. Every tone is computed, whatever the tone mask.

``bank_busy_o[b]`` is high from the cycle after the acceptance of a trigger
that opens a window of bank ``b`` through the cycle in which that window's
result leaves. ``busy_o`` is high while any window is in that interval and
while ``entry_valid_o`` is high.

Kernel firmware port
^^^^^^^^^^^^^^^^^^^^

Each bank's taps are one 256 x 256-bit single-port SRAM. Word ``j`` holds tap
``j`` of all eight tones, tone ``t`` in bits ``[32t + 31 : 32t]`` with ``wi`` in
the low half. Firmware reaches one tap of one tone at a time, by
read-modify-write of the word.

=================  =====  ============================================================
signal             width  meaning
=================  =====  ============================================================
``fw_req_i``       1      one-cycle request; a new request only after ``fw_done_o``
``fw_we_i``        1      1 write, 0 read
``fw_bank_i``      1      bank to access
``fw_tap_i``       8      tap ``j``
``fw_tone_i``      3      tone ``t``
``fw_wdata_i``     32     ``{wq, wi}`` for a write
``fw_done_o``      1      one-cycle pulse, at most 4 cycles after the request
``fw_rdata_o``     32     ``{wq, wi}`` read, with ``fw_done_o`` and held until the next request
=================  =====  ============================================================

A write changes only the addressed tap. Firmware may reach only a bank that no
window uses (``bank_busy_o[b]`` low), which the register file guarantees by
refusing parameter accesses while a swap is pending. A firmware access to a
bank in use is a fault that the feedline asserts against; its outcome is not
specified.

Reset
^^^^^

Reset in mid-window discards every pending and running window, the trigger
queue and any firmware access. A firmware access cut by reset gives no
``fw_done_o``, and the tap it wrote holds its old or its new value. After reset the sample count restarts at 0, the
previous window end ``E`` is 0, and a trigger offered from the first cycle
after reset is accepted at cycle 1 when ``enable_i`` is high. The kernel SRAMs keep their
contents.

The pins of the kernel SRAMs (chip enable, write enable, address and write
data) are driven only by flops without an asynchronous clear, and the stages
of an access take their reset at a rising edge of ``clk_i``, two or three
edges after ``rst_ni`` falls. A reset at any point of an access therefore
leaves the SRAM pins steady up to the next edge, and an access taken at the
edge where reset asserts is stopped before it writes. This needs ``rst_ni``
low for at least two rising edges, as the reset synchronizer holds it. A
firmware request is taken from the fifth rising edge after ``rst_ni`` falls,
so at cycle 2 or later after any reset, and from cycle 0 after a reset of
four edges or more.

Feedline ports
^^^^^^^^^^^^^^

=======================  =========  ========================  ======================================
port                     direction  type                      contents
=======================  =========  ========================  ======================================
``clk_i``, ``rst_ni``    in         logic                     clock, synchronized reset
``enable_i``             in         logic                     triggers may be accepted
``adc_i``                in         ``zq_adc_word_t``         four samples, lane 0 first
``trig_valid_i``         in         logic                     trigger offered
``trig_i``               in         ``zq_trigger_t``          lane, tone mask, round, final, prepared
``trig_bank_i``          in         logic                     bank chosen for the offered trigger
``trig_swap_late_i``     in         logic                     offered trigger is swap-late (no window)
``trig_out_of_range_i``  in         logic                     offered trigger is far (range verdict)
``trig_ready_o``         out        logic                     trigger accepted when valid
``entry_valid_o``        out        logic                     accepted trigger out of the queue
``entry_o``              out        ``zq_trig_entry_t``
``entry_ready_i``        in         logic
``res_valid_o``          out        logic                     one cycle per window
``res_o``                out        ``zq_window_result_t``    eight tones' I and Q, bank
``decim_i``              in         u7                        ``D``
``boxcars_i``            in         u11                       ``B``
``align_i``              in         u5                        ``ALIGN``
``freq_i[8]``            in         u32                       ``FREQ`` per tone
``phase_i[8]``           in         u32                       ``PHASE`` per tone
``kernel_len_i[2]``      in         u9                        ``K`` per bank
``out_shift_i[2][8]``    in         u6                        ``SHIFT`` per bank and tone
``fw_*``                 in/out                               kernel firmware port, above
``busy_o``               out        logic                     trigger, window or entry in flight
``bank_busy_o[2]``       out        logic                     bank used by a pending or running window
=======================  =========  ========================  ======================================

Front-end internal interfaces
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The sample ingress registers each sample word and gives it, ``ZqSampleIngressLatency``
cycles after it was sampled from ``adc_i``, with a ``zq_word_ctrl_t`` that
describes it: which lanes lie inside a window, whether and at which lane a
window starts, and whether and at which lane a boxcar closes, with the
boxcar's index, whether it is the window's last and its bank. A word holds at
most one window start and one boxcar close, because ``D`` is at least 4. When
both occur, the close belongs to the window before the start (zero gap or a
gap of one to three samples) or, with ``D = 4`` and start lane 0, to the new
window's first boxcar.

=======================  ======================================  ==========================================
unit                     inputs                                  outputs
=======================  ======================================  ==========================================
``zq_sample_ingress``    ``adc_i``, trigger port,                ``word_o`` (``zq_adc_word_t``),
                         ``trig_bank_i``, ``enable_i``,          ``ctrl_o`` (``zq_word_ctrl_t``),
                         ``decim_i``, ``boxcars_i``,             ``ZqSampleIngressLatency`` cycles after
                         ``align_i``                             the word; ``entry`` stream; window
                                                                 state for ``busy_o`` and ``bank_busy_o``
``zq_nco_mixer``         ``word_i``, ``ctrl_i``, ``freq_i``,     ``mix_o`` (``zq_mix_word_t``, tone and
                         ``phase_i``                             lane), ``ctrl_o``, exactly
                                                                 ``ZqMixerLatency`` cycles later;
                                                                 ``ctrl_early_o``, the same control one
                                                                 cycle ahead of ``ctrl_o``
``zq_integrator``        ``mix_i``, ``ctrl_i``,                  ``box_valid_o``, ``box_o``
                         ``ctrl_early_i``                        (``zq_boxcar_t``), exactly
                                                                 ``ZqIntegratorLatency`` cycles after the
                                                                 word in which the boxcar closes
``zq_kernel_filter``     ``ctrl_i`` from the ingress (to fetch   ``res_valid_o``, ``res_o``, firmware
                         taps ahead), ``box_valid_i``,           port outputs
                         ``box_i``, ``kernel_len_i``,
                         ``out_shift_i``, firmware port
=======================  ======================================  ==========================================

The integrator decodes which lanes of a word finish the closing boxcar and
which begin the next one from ``ctrl_early_i`` and registers the result once for
each half of every tone's I and Q sums, so that the window control reaches the
sums from registers of their own. ``ctrl_early_i`` must therefore be the control of
the word that ``mix_i`` and ``ctrl_i`` carry one cycle later.

The ingress ``ctrl_o`` reaches the kernel filter ``ZqMixerLatency +
ZqIntegratorLatency`` cycles before the matching boxcar sum, so the filter can
read tap ``min(k, K - 1)`` from its bank's SRAM in time. ``ZqFeLatency`` is
``ZqSampleIngressLatency + ZqMixerLatency + ZqIntegratorLatency`` plus the
kernel filter's own latency from ``box_valid_i`` to ``res_valid_o``.

ADC top level
~~~~~~~~~~~~~

=======================  =========  =========================  ==========================================
port                     direction  type                       contents
=======================  =========  =========================  ==========================================
``clk_i``                in         logic                      clock
``rst_ni``               in         logic                      asynchronous reset, active low
``s_axil_req_i``         in         ``zq_axil_req_t``          AXI4-Lite requests
``s_axil_rsp_o``         out        ``zq_axil_rsp_t``          AXI4-Lite responses
``adc_i[4]``             in         ``zq_adc_word_t``          four samples of each feedline, lane 0 first
``trig_valid_i[4]``      in         logic                      trigger offered on feedline ``f``
``trig_i[4]``            in         ``zq_trigger_t``           lane, tone mask, round, final, prepared
``trig_ready_o[4]``      out        logic                      trigger accepted when valid
``m_axis_det_req_o``     out        ``zq_axis_req_t``          detector frames
``m_axis_det_rsp_i``     in         ``zq_axis_rsp_t``          ``tready`` from the decoder
``fb_o[4]``              out        ``zq_feedback_t``          feedback port of lane ``f``, valid only
=======================  =========  =========================  ==========================================

The struct types are type parameters of ``zq_adc_top``, as in the IQ build.
Cycle 0 is the first rising edge of ``clk_i`` at which the synchronized reset
is released, which is the third rising edge at which ``rst_ni`` is high. The
word at ``adc_i[f]`` in cycle ``c`` holds samples ``4c`` to ``4c + 3`` of
feedline ``f``. Timestamps of the ADC build are sample counts on this scale,
and the windows, ``OVERRUN`` and the results of each feedline follow the front
end's rules with that feedline's ``D``, ``B`` and ``ALIGN``.

Triggers
~~~~~~~~

``trig_ready_o[f]`` is low in reset and at cycle 0, while ``CTRL.ENABLE`` is 0,
while the trigger queues of feedline ``f`` have no room, and in the one cycle
in which a swap request takes effect (between the acceptance of the ``SWAP``
write and its response). It never depends on ``trig_valid_i``. As at the front
end, a trigger may be withdrawn or changed until it is accepted, and only the
trigger offered in the accepting cycle counts. No accepted trigger is ever
lost.

In the cycle ``c`` in which a trigger is accepted, three things are decided
against the state of that cycle, for each of the four ports independently:

* Its **bank** is the bank that the rule of `Parameter banks and the swap`_
  gives its round: while a swap is pending, the new bank when
  ``diff(round, R_swap) >= 0`` and the old bank otherwise; the active bank
  when no swap is pending. The trigger is **swap-late** when a swap is
  pending, its round condition holds in cycle ``c`` (tested with ``h`` as it
  is then), and ``diff(round, R_swap) < 0``. Every record of the
  trigger reports this bank, and a trigger that is not swap-late uses it for
  its window's kernel taps, ``K`` and output shifts and for its records.
* Its **range verdict**: the trigger is *far* when ``diff(round, h) >= 32``,
  with ``h`` the window base as it is in cycle ``c``. Every entry of a far
  trigger is OUT_OF_RANGE at the tagger (or UNMAPPED, or OVERRUN, see below),
  whatever the window base when it is tagged.
* The **highest round**: when ``0 <= diff(round, h) < 32`` and at least one
  tone of the mask is enabled in the channel map, the highest round becomes
  the later of itself and the trigger's round. A resynchronisation whose
  completing entry is granted in cycle ``e`` sets it to ``y2`` from cycle
  ``e + 4`` on (the tagger decides in cycle ``e + 3``), so a swap request that
  takes effect in cycle ``e + 4`` or later takes ``R_swap = y2 + 1`` (or one
  past a later round accepted since), and one that takes effect earlier takes
  one past the highest round before. ``CTRL.RESTART`` and reset clear it. A swap request
  records ``R_swap`` as one past the highest round, counting every trigger
  accepted before the cycle in which the request takes effect (no trigger is
  accepted in that cycle), or ``h`` when the highest round is clear. This
  replaces "newest round opened" of the IQ build.

Trigger expander
~~~~~~~~~~~~~~~~

Every accepted trigger, OVERRUN or not, leaves the feedline's queue in the
cycle after its acceptance and is taken by the expander into one of two queues
of its feedline, the window queue of ``ZqExpWindowDepth`` (2) triggers or the
OVERRUN queue of ``ZqExpOverrunDepth`` (8) triggers. A trigger with an empty
tone mask is queued nowhere. A trigger taken in cycle ``c + 1`` can be granted
from cycle ``c + 2`` on.

The class of a trigger is known only when it leaves the feedline's queue, so
room is kept in both queues. A trigger can be accepted on feedline ``f`` in
cycle ``c`` only when, counting the trigger taken in cycle ``c`` (unless its
tone mask is empty) and not counting the grants of cycle ``c``, the window
queue holds fewer than 2
triggers and the OVERRUN queue fewer than 8. Ready can therefore fall for room
with one window trigger queued and a second one taken in the same cycle, or
with eight OVERRUN triggers, and not with fewer.

Window triggers alone never hold ready low. Two window triggers of one
feedline are accepted at least 60 cycles apart, because ``S`` grows by at
least ``W >= 240`` samples from one to the next. Window heads win over OVERRUN
heads, and each feedline's window head is granted at least once in every four
grants, so a window trigger of eight tones accepted in cycle ``c`` has left its
queue by cycle ``c + 33``. This covers back-to-back zero-gap windows of 60
cycles with full tone masks on all four feedlines.

In every cycle the expander grants at most one **entry**, one tone of one
queued trigger, and hands it to the tagger. A window queue's head trigger
always wins over every OVERRUN queue. An OVERRUN head takes part only while
its feedline has credit (below). Among feedlines of one class the grant goes
round robin: each class has a pointer to the feedline it granted last
(feedline 3 after reset and after ``CTRL.RESTART``), and the grant goes to the
first feedline with a head of that class that takes part, in the order
pointer + 1, pointer + 2, pointer + 3, pointer, modulo 4. The tones of a
trigger are granted in increasing tone order, and the trigger leaves its queue
with its last tone.

OVERRUN records can wait at the record join for room in the merge (see
`Records of a window`_), so the expander limits how many of them a feedline
has on the way. Here and in `Records of a window`_, an OVERRUN entry is an
entry of a trigger in the OVERRUN queue (an OVERRUN or swap-late trigger), and
its record is an OVERRUN record whatever its status (OVERRUN, UNMAPPED, LATE or
OUT_OF_RANGE). Let ``P_f(t)`` be the number of OVERRUN entries of feedline
``f`` granted since reset in cycles before ``t``, less the number of OVERRUN
records of feedline ``f`` that entered lane ``f`` since reset in cycles before
``t``. Feedline ``f`` has **credit** in cycle
``t`` when ``P_f(t) < ZqJoinOverrunDepth`` (8), so the join's OVERRUN FIFO of
8 records never overflows. A record enters its lane at the earliest five
cycles after its grant, so 8 credits let a feedline that is alone be granted an
OVERRUN entry in every cycle. A feedline without credit keeps its OVERRUN
triggers queued, and its trigger ready falls once its OVERRUN queue is full.

The tagger treats an entry granted in cycle ``T`` as an IQ point accepted in
cycle ``T``: its shot tag is the number of entries granted since reset or
``CTRL.RESTART``, and every timing rule of `Rounds`_ (window base as in cycle
``T + 3``, handover, timers, waiting) applies with ``T`` as its acceptance
cycle. Its timestamp is its trigger's ``S``. Its channel is ``8f + t``, and its
round, final flag and prepared label are its trigger's. The entry is its
trigger's lead entry (see `Rounds`_) when its tone is enabled in the channel
map and no lower tone of the mask is. The expander marks it from the channel
map, which cannot change while a trigger is queued.

Tagging in the ADC build
~~~~~~~~~~~~~~~~~~~~~~~~

Each entry is checked as in `Rounds`_, with one rule inserted after rule 1:
an entry of a far trigger is OUT_OF_RANGE. It acts on the pending entries of
a resynchronisation like any other OUT_OF_RANGE entry. A far entry that finds
``d < 32`` when it is tagged, because handovers or a resynchronisation moved
``h`` after its trigger was accepted, can still become its feedline's pending
entry but cannot complete a pair. This includes a far entry already behind
``h``.

These rules bound the recovery after an outage:

* While every mapped entry tagged is OUT_OF_RANGE, a feedline whose far
  triggers have an enabled tone and carry rounds that step by 0 or 1 makes
  the tagger resynchronise at the lead entry of its second far trigger at the
  latest. The one exception is a lead entry that handovers of held rounds have
  brought to ``d < 32``. It becomes the pending entry, and the feedline's next
  trigger is then either in range or far, in which case its lead entry
  completes the pair.
* A single far trigger, whatever its number of tones, never resynchronises,
  and neither do far triggers whose rounds step by more than 1.
* When feedlines resume at different rounds, the first pair completed in
  tagging order gives ``y2``. The window base takes ``y2 + 1`` in cycle
  ``e + 4``, and triggers accepted before then keep their verdict. A feedline
  whose later triggers lie in the new window joins the frames, and one whose
  rounds lie behind ``h`` gives LATE records until they reach it. A feedline
  whose rounds lie 32 or more past the new window stays OUT_OF_RANGE for as
  long as the others send in-range entries between its triggers, because each
  of those clears its pending entry. It cannot pull the window away from
  feedlines that are in step. ``OUT_OF_STEP`` names such a feedline (see
  `Feedlines out of step`_), and firmware brings it back by a restart.
* The records of a far trigger keep the bank chosen at its acceptance, also
  when they are tagged after a resynchronisation. Their rounds are not in any
  frame.

Feedlines out of step
^^^^^^^^^^^^^^^^^^^^^

The tagger keeps a count of consecutive **stray lead entries** for each
feedline. A lead entry is stray when the rules give it the status LATE or
OUT_OF_RANGE (for an entry of an OVERRUN trigger, the status before it is
shown as OVERRUN; a swap-late entry counts by the same status). A lead entry
of the feedline with any other status sets the count to 0, and entries that
are not lead entries leave it alone. When the count reaches
``ZqOutOfStepLeads`` (16), bit ``f`` of ``OUT_OF_STEP`` is set, and the count
stays at 16 while the feedline's lead entries stay stray.

If the 16th consecutive stray lead entry of feedline ``f`` is granted in cycle
``e``, a read of ``OUT_OF_STEP`` whose address is accepted in cycle ``R >= e +
8`` returns bit ``f`` set, and a read accepted in ``R <= e + 1`` returns it as
it was before (set only by earlier entries). A write of 1 to bit ``f`` clears
the bit and the feedline's count, so the bit is set again only after 16 more
consecutive stray lead entries. A stray lead entry granted within 8 cycles
of the write's acceptance, before or after it, may be counted before the clear
(and so forgotten) or after it. A write of 0 changes nothing, and the write is
never refused for the state of the block. When a clear and a set of one bit
fall in the same cycle, the set wins. ``CTRL.RESTART`` and reset set every
count to 0, and reset clears every bit. A restart does not clear the bits.

A feedline in step with the others never sets its bit, because its lead
entries are NORMAL (or DUPLICATE). After a resynchronisation the feedlines
that resumed at other rounds keep sending stray lead entries and set their
bits within 16 triggers. Firmware then clears ``ENABLE``, waits for
``DRAINED``, writes ``ROUND_START``, restarts, clears the bits and enables, and
every feedline whose triggers then carry rounds from ``ROUND_START`` is back in
the frames.

Every entry of an OVERRUN trigger whose channel is enabled gets the status
OVERRUN, whatever status the rules give it, unless the trigger is swap-late
(see `The swap in the ADC build`_). Its effect on the rounds is that of
the status the rules give: it fills its frame position, as an erasure, only
where it would otherwise be NORMAL, and it counts toward a resynchronisation
where it would be OUT_OF_RANGE. A record with status OVERRUN is counted in
``CNT_OVERRUN`` and not in any other status counter. It is not classified, has
I and Q of 0 and is an erasure on the feedback port and in the frame. An entry
of an OVERRUN trigger on a disabled channel is UNMAPPED.

Records carry a 12-bit **generation**, which counts the resynchronisations and
restarts since reset. A record has the generation in force when its entry is
tagged, the second OUT_OF_RANGE entry of a resynchronisation still having the
old one. A closed round carries the generation of its records.

Records of a window
~~~~~~~~~~~~~~~~~~~

The records of a window trigger wait until its window's result. Let ``L`` be
the cycle in which the window's last sample is at ``adc_i[f]``, so the result
leaves the front end in cycle ``R = L + ZqFeLatency``. The window's ``k``
records enter lane ``f`` in tone order, record ``p`` (from 0) in cycle
``R + ZqJoinLatency + p``, with the I and Q of its tone from the result. Its
feedback record is on ``fb_o[f]`` in cycle

    L + ZqAdcFbLatency + p

with ``ZqAdcFbLatency = 35``, so the eighth tone leaves 42 cycles after the
window's last sample, within the 48-cycle limit of the requirements. This
holds whatever the traffic on the other feedlines and whatever OVERRUN records
are passing. A window whose trigger has an empty tone mask gives no record.

The records of an OVERRUN trigger leave the tagger ``ZqTaggerLatency + 1``
(4) cycles after their grant. Each enters lane ``f`` in the first cycle ``X``, from
the next one on, in which

* no window record enters that lane,
* every earlier OVERRUN record of the feedline has entered it, and
* the occupancy ``O_f(X)`` is below ``ZqMergeOverrunLimit`` (24).

``O_f(X)`` is the number of records of lane ``f``, window and OVERRUN alike,
that entered the lane in cycles before ``X`` and had not left the merge in
cycles before ``X`` (see `Lanes, feedback and merge`_ for the cycle in which a
record leaves the merge). Its feedback record follows ``ZqLaneLatency + 1``
(20) cycles after it enters the lane, so a record that enters at once reaches
``fb_o[f]`` 25 cycles after its grant, and always within ``ZqOverrunFbBound``
(1,024) cycles of its trigger's acceptance (see `Feedback bound of OVERRUN
records`_).

Lanes, feedback and merge
~~~~~~~~~~~~~~~~~~~~~~~~~

Lane ``f`` classifies the channels of feedline ``f`` with the rules of
`Classification`_ and holds both banks of their parameters in flops. Its
records reach ``fb_o[f]`` one cycle after they leave the lane. ``fb_o[f]``
carries the fields of the IQ build's feedback port, the timestamp being the
window's ``S``.

The records of the four lanes pass through four FIFOs of ``ZqMergeDepth`` (32)
records and a round-robin arbiter, which gives the assembler and the
statistics one record per clock. A record that enters lane ``f`` in cycle
``X`` leaves the lane in cycle ``X + ZqLaneLatency`` and is in FIFO ``f`` from
cycle ``X + ZqLaneLatency + 1``, its feedback cycle. In every cycle in which a
FIFO holds a record, the arbiter grants the first non-empty FIFO in the order
last + 1, last + 2, last + 3, last, modulo 4, where last is the FIFO it granted
last, and the granted record leaves the merge in the next cycle.
After reset the arbiter counts lane 3 as granted last, and ``CTRL.RESTART``
leaves it as it is. The merge order decides when OVERRUN records enter their
lanes, and it also sets the timing of drops behind a stalled decoder.

Window records never wait for room, so the occupancy rule of `Records of a
window`_ is what bounds the FIFOs. ``O_f`` never exceeds 32:

* An OVERRUN record enters only while ``O_f`` is below 24, so ``O_f`` rises
  above 24 only through window records, which arrive in bursts of at most
  eight per window, and the bursts of one feedline start at least 60 cycles
  apart.
* At most 19 records of lane ``f`` are inside the lane and one leaves the
  merge, so FIFO ``f`` holds a record whenever ``O_f`` is above 20. The
  arbiter then grants it at least once in every four cycles, and in the 52 or
  more cycles between the end of one burst and the start of the next, at least
  13 records leave. ``O_f`` is therefore back below 24 before the next burst.

FIFO ``f`` holds only records counted in ``O_f``, and so does the record it
takes in, so it never holds more than 31 records when it takes one. Its
overflow is asserted against.

Feedback bound of OVERRUN records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We bound the wait of the last record of an OVERRUN trigger of feedline ``f``,
which is the longest wait of the trigger's records. When the trigger is
accepted, at most seven earlier triggers are in the feedline's OVERRUN queue of
the expander, and at most 8 OVERRUN records of the feedline are granted and not
yet in the lane. At most 72 OVERRUN records of feedline ``f``, the last record
included, must therefore enter lane ``f`` in order.

These records wait in two places, and each passes at least 7 of them in every
60 cycles while it holds one:

* The expander grants an entry in every cycle in which a head takes part.
  Every feedline accepts a window trigger at most once in 60 cycles, so window
  entries take at most 32 of every 60 grants, and feedline ``f`` gets at least
  one of every four OVERRUN grants while it has credit.
* At the record join, the records wait while ``O_f`` is 24 or more. The
  arbiter then grants FIFO ``f`` at least 15 times in 60 cycles, and the
  window records of lane ``f`` take at most 8 of these.

Counted in whole periods of 60 cycles, 72 records take at most 11 periods,
660 cycles. To this we add the start of each place:

* 35 cycles at the expander. A window trigger leaves its queue within 33
  cycles of its acceptance and the next one of its feedline comes at least 60
  cycles later, so each window queue holds at most one trigger. At most 32
  window grants and 3 OVERRUN grants to other feedlines therefore come before
  the first grant to feedline ``f``.
* 92 cycles at the merge. ``O_f`` falls from 32 to 23 and a window burst of
  lane ``f`` passes, 17 records that leave at least once in every four cycles
  while FIFO ``f`` holds a record (68 cycles), after three cycles of
  arbitration and the 21 cycles before FIFO ``f`` holds a record.
* 27 fixed cycles: 2 from acceptance to the first grant, 5 from a grant to the
  lane entry and 20 from the lane entry to the feedback port.

The sum is 814 cycles, within ``ZqOverrunFbBound`` (1,024). It covers a
single feedline flooded with OVERRUN triggers beside zero-gap 240-sample
windows on the others, and all four flooded with such windows on each.

Frames in the ADC build
~~~~~~~~~~~~~~~~~~~~~~~

A round can close at the tagger up to one window plus the pipeline before its
last records exist. The assembler therefore tracks every round by its records:

* A round handed over enters the assembler's queue 21 cycles after its
  handover, as in the IQ build. It is **waiting** once, in addition, every
  record that the tagger counted for it (the ``arrived`` count of its handover)
  has reached its slot. In the IQ build this always holds already.
* The emitter takes the head of the queue only once it is waiting. Frames leave
  in round order, as in the IQ build.
* While more than ``DEPTH`` rounds are in the queue, not counting the round
  being emitted, the head is dropped once it is waiting. A round is never
  dropped behind one that is not, so a gap frame never overtakes a frame.
* When 31 of the queue's 32 entries are filled, the head is dropped at once,
  waiting or not. This happens only when many rounds close within one window
  behind a stalled decoder.
* A record that matches a round that has been handed over and has not yet
  left the queue (same round, slot and generation) is written. Any other
  record reaching the assembler is discarded and counted in
  ``CNT_DISCARDED`` when its round lies outside the kept rounds (as in the IQ
  build), or when its generation is not that of the latest handover or
  skip. Every record of a round
  abandoned by a resynchronisation is discarded and counted exactly once:
  one that reaches the assembler after the skip report when it arrives, and
  an earlier one, which is written and then hidden by the new round's arrival
  mask, at the skip report.
* A record reaches the assembler in the cycle in which it leaves the merge,
  and it is checked by the rules above in the next cycle, against the queue
  and the kept rounds as they are after that cycle's take or drop. A record
  of a round dropped in cycle ``D`` (the event cycle of
  ``CNT_DROPPED_ROUNDS``) is therefore written into the round's slot, which
  the drop releases, when it reaches the assembler in cycle ``D - 2`` or
  earlier, and it is discarded and counted when it reaches it in cycle
  ``D - 1`` or later. Every record that fills a frame position is either
  written or discarded and counted, never both and never neither.

Only records that fill their frame position write a slot: NORMAL records,
and OVERRUN records where the rules would give NORMAL. The record carries this
as its ``in_frame`` flag.

The swap in the ADC build
~~~~~~~~~~~~~~~~~~~~~~~~~

Mixture parameters, kernel taps, ``K`` and output shifts form one parameter
set and swap together. A trigger takes its bank, and is found swap-late or
not, in its acceptance cycle ``c`` (see `Triggers`_).

A trigger accepted before the request takes effect keeps the bank that was
active at its acceptance, whatever its round. Most such triggers have rounds
below ``R_swap``, because an entry that opens a round raises the highest
round. A far trigger (see `Tagging in the ADC build`_) does not, so its round
can be at or above ``R_swap``. Its OUT_OF_RANGE records then report and read
the old bank while the swap is pending. They fill no frame position, and the
swap waits for them as for any other old-bank record in flight.

A swap-late trigger uses no bank. Its front end treats it as OVERRUN: it has
no window and leaves ``E`` as it was, also when ``S < E`` would make it
OVERRUN anyway, and its entries pass the expander's OVERRUN queue. Its
entries get the status that the rules of `Tagging in the ADC build`_ give an
entry of a trigger that is not OVERRUN: LATE, UNMAPPED, or OUT_OF_RANGE when a
long resynchronisation has moved ``h`` far past its round, which then acts as
any OUT_OF_RANGE entry on a resynchronisation. Their records are
swap-late records as in the IQ build: not classified, I and Q of 0, the old
bank reported, counted by their status and never in ``CNT_OVERRUN``, and no
frame position filled.

The swap completes in the first cycle, from the one in which the request
takes effect, in which the round condition holds and nothing of the old bank
is in flight: no trigger of the cycle that is not swap-late takes the old
bank, no record of such an old-bank trigger has yet to enter its lane, and no
old-bank window is pending or running in a front end. In the cycle in which
the request takes effect this needs, as in the IQ build, that no round has
been opened (the highest round is clear).

Once the round condition holds, a trigger takes the new bank or is swap-late,
so only what was accepted before holds the swap off. Let ``X`` be as in the
IQ build. An old-bank trigger accepted in cycle ``X - 1`` or earlier starts
its window at most 8 cycles after its acceptance (``ALIGN``), the window ends
at most 1,200 cycles later, and its records enter their lane within 22 cycles
of its last sample. OVERRUN records enter their lane within
``ZqOverrunFbBound`` of their trigger's acceptance. That bound already takes
every queue place ahead of a record as filled, whatever its trigger, so it
holds with swap-late triggers in the OVERRUN queues too. The swap therefore
completes at most 1,240 cycles after ``X``, whatever the triggers.

A front end's ``bank_busy_o[b]`` covers its windows of bank ``b`` from the
cycle after acceptance to the result, and a swap-late trigger opens none.
While a swap is pending, ``PARAM``, ``KERNEL_LEN``, ``OUT_SHIFT`` and
``KERNEL_DATA`` accesses are refused with SLVERR and counted in
``CNT_REFUSED``, so firmware reaches neither a bank in use nor the active
bank.

Drain in the ADC build
~~~~~~~~~~~~~~~~~~~~~~

``STATUS.DRAINED`` is 1 when, beyond the conditions of the IQ build, no
trigger is queued in a front end or the expander, no window is pending or
running, no record waits for its window or to enter a lane, the merge FIFOs
are empty, and every round handed over is waiting or gone. Static writes and
``CTRL.RESTART`` are refused until then.

ADC registers
~~~~~~~~~~~~~

The ADC build adds these registers. In the IQ build their addresses are not
listed. ``BUILD`` reads ``0x0020_0401`` and ``FB_LATENCY`` reads
``ZqAdcFbLatency`` (35). ``CHANNEL_MAP`` and ``PARAM`` cover channels 0 to 31,
and the addresses of higher channels are not listed.

==============  ==================  ======  ===========================================================
address         name                access  fields
==============  ==================  ======  ===========================================================
0x0200 + 4f     ``FEEDLINE[4]``     static  [6:0] DECIM ``D``, [18:8] BOXCARS ``B``, [28:24] ALIGN;
                                            reset D 4, B 60, ALIGN 0
0x0210 + 4f     ``KERNEL_LEN[4]``   shadow  [8:0] ``K`` of feedline ``f``, 1 to 256; reset 1 in both banks
0x0220          ``KERNEL_SELECT``   RW      [7:0] TAP, [10:8] TONE, [13:12] FEEDLINE; reset 0
0x0224          ``KERNEL_DATA``     shadow  [15:0] ``wi``, [31:16] ``wq`` of the selected tap
0x0228          ``OUT_OF_STEP``     W1C     [3:0] one bit per feedline, see `Feedlines out of step`_; reset 0
0x0280 + 4c     ``OUT_SHIFT[32]``   shadow  [5:0] output shift of channel ``c``, 0 to 47; reset 0 in both
                                            banks
0x0300 + 4c     ``FREQ[32]``        static  [31:0] ``FREQ`` of channel ``c``; reset 0
0x0380 + 4c     ``PHASE[32]``       static  [31:0] ``PHASE`` of channel ``c``; reset 0
==============  ==================  ======  ===========================================================

Range rules, each checked before the state of the block and not counted:

* A ``FEEDLINE`` write is refused unless ``4 <= D <= 64``, ``B >= 1``,
  ``240 <= B * D <= 4800`` and ``ceil(B * D / 4) + 64 <= TIMEOUT``.
* A ``TIMEOUT`` write is refused when the value is under
  ``ceil(W / 4) + ZqAdcTimeoutMargin`` (64), where ``W`` is the largest
  ``B * D`` of the four feedlines, because a round can close at the tagger one
  window before its records exist.
* A ``KERNEL_LEN`` write outside 1 to 256 and an ``OUT_SHIFT`` write above 47
  are refused.

"Shadow" registers reach the shadow bank. A read returns the shadow bank's
value, and a write changes only the shadow bank. Both are refused while a
swap is pending (counted). ``KERNEL_DATA`` reaches the tap selected by
``KERNEL_SELECT`` in the shadow bank's kernel memory of that feedline, one
256-bit word per tap with tone ``t`` in bits ``[32t + 31 : 32t]``. Its write
is a read-modify-write of the word that changes only the selected tone, and the
response follows once the memory access is complete. The kernel memories are
not reset.

Counters in the ADC build count as in the IQ build. For the tagger's counters
the event cycle ``e`` is the entry's grant cycle. ``CNT_LEAK`` and
``CNT_DISCARDED`` have no stated delay in the ADC build, and tests read them
while the block is drained.

Statistics in the ADC build
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The statistics unit watches the merged stream. A write to ``STATS_CTRL`` or
``CAPTURE_CTRL`` applies to the records that leave the merge after the first
cycle in which its ``b_valid`` is high. Tests therefore change these settings
only while no record is between the lanes and the statistics.

Reset in the ADC build
~~~~~~~~~~~~~~~~~~~~~~

Reset discards every queued trigger, pending or running window, queued entry
and record, and the merge FIFOs, as well as the state of the IQ build. Trigger
ready and every ``fb_o[f].valid`` are low while the block is in reset. The
kernel memories keep their contents, which are unknown after power-up.

ADC internal interfaces
~~~~~~~~~~~~~~~~~~~~~~~

=======================  ==========================================  ==================================================
unit                     inputs                                      outputs
=======================  ==========================================  ==================================================
``zq_trig_select``       trigger ports and each feedline's ready,    ``bank_o[4]``, ``swap_late_o[4]`` and
                         epoch state, ``base_i``, channel map,       ``out_of_range_o[4]`` to the feedlines,
                         tagger resync (``resync_i``,                ``newest_valid_o``, ``newest_round_o``,
                         ``resync_round_i``), ``restart_i``, lane    ``bank_select_valid_o``, ``bank_select_o`` to the
                         entries (valid and bank per lane)           epoch, ``inflight_o[1:0]`` (records of each bank
                                                                     between acceptance and their lane, swap-late
                                                                     records not counted)
``zq_trig_expander``     feedline ``entry`` streams, channel map,    ``entry_ready_o[4]``, ``room_o[4]`` (a trigger may
                         ``restart_i``, OVERRUN lane entries         be accepted), tagger entry (``point_valid_o``,
                         (``enter_overrun_i[4]``)
                                                                     ``point_o``, ``info_o``, ``zq_entry_info_t``),
                                                                     window descriptors (``zq_window_desc_t``) per
                                                                     feedline, ``busy_o``
``zq_record_join``       tagger records of its feedline, window      lane input (``lane_valid_o``, ``lane_rec_o``),
                         descriptors, front-end result, merge        ``busy_o``
                         grant of its lane (``merge_pop_i``)
``zq_param_flops``       as ``zq_param_bank``, eight channels        as ``zq_param_bank``
``zq_lane_merge``        four lanes' results                         ``res_valid_o``, ``res_o``, ``pop_o[4]`` (grant of
                                                                     each lane), ``busy_o``
``zq_adc_lanes``         four joins' inputs, firmware parameter      ``fb_o[4]``, merged records, ``busy_o``, lane
                         port                                        entries for the in-flight count, OVERRUN lane
                                                                     entries (``enter_overrun_o[4]``)
=======================  ==========================================  ==================================================

The shot tagger takes ``info_i`` (``zq_entry_info_t``) with each point in the
ADC build, from which it takes the timestamp, bank, OVERRUN flag, range
verdict and lead flag. In the IQ build it ignores it. It gives ``resync_o`` and
``resync_round_o`` in the cycle it resynchronises. The detector assembler
applies the generation rules above only when ``Cfg.build`` is the ADC build.

The ``OUT_OF_STEP`` bits are held in the register file, and the counts of stray
lead entries in the tagger. The tagger raises bit ``f`` of ``out_of_step_set_o``
for one cycle when the count of feedline ``f`` reaches ``ZqOutOfStepLeads``,
four cycles after the entry's grant. A write of 1 to a bit gives a one-cycle
pulse of that bit on ``out_of_step_clear_o``, which clears the count in the
tagger and the bit in the register file at the same edge. A set in the cycle of
the pulse wins in both, so the count stays at ``ZqOutOfStepLeads`` with the bit.

Internal interfaces
-------------------

The units exchange the structs of ``zq_pkg``; every unit takes the
configuration struct ``Cfg`` as its only value parameter. All signals below
are synchronous to ``clk_i`` and every unit has the active-low asynchronous
reset ``rst_ni``. ``valid`` signals without a ``ready`` cannot be refused.

Both tops instantiate ``zq_core``, which holds the register file, the shot
tagger, the epoch, the lanes, the detector assembler, the statistics, the
counter sum and the drain status. Each top keeps its reset synchronizer and
its own ingress: ``zq_iq_ingress`` in the IQ build, and the front ends and the
trigger path in the ADC build. ``Cfg.build`` selects the core's lane section:

* ``zq_iq_lanes`` in the IQ build holds one lane, the SRAM parameter bank
  (``zq_param_bank``) and the feedback register. The tagger gives the epoch
  its newest round and bank choices, and the lane reports the banks it reads.
* ``zq_adc_lanes`` in the ADC build holds the four record joins, the lanes
  with their flop banks (``zq_param_flops``), the feedback registers and the
  merge. The trigger path gives the epoch its newest round, bank choices and
  bank use through the core's ports, and the core returns the lane entries for
  the in-flight count and the OVERRUN lane entries for the expander's credit.

Both parameter stores hand their read data to ``zq_param_read``, which
registers the datapath's parameter set and the firmware read word and holds
the access checks, so the two stores answer with the same timing.

============================  ==========================================  =================================================
unit                          inputs                                      outputs
============================  ==========================================  =================================================
``zq_core``                   AXI4-Lite request, tagger entry             AXI4-Lite response, ``m_axis_det`` request,
                              (``point_valid_i``, ``point_i``,            ``fb_o`` per lane, ``enable_o``; ADC build:
                              ``point_info_i``), ``front_busy_i``,        settings and epoch state for the trigger path
                              ``m_axis_det`` response; ADC build:         and front ends, tagger resync, lane entries
                              trigger path epoch inputs (``trig_*``),
                              window descriptors and results per lane,
                              kernel access answer
``zq_iq_lanes``               tagger records, epoch state, firmware       ``fb_o``, classified records (``res_valid_o``,
                              parameter port                              ``res_o``), ``bank_busy_o``, ``busy_o``
``zq_iq_ingress``             ``s_axis_iq`` request, ``enable_i``         ``s_axis_iq`` response, ``point_valid_o``,
                                                                          ``point_o`` (``zq_point_t``), one cycle after
                                                                          acceptance
``zq_shot_tagger``            ``point_valid_i``, ``point_i``, channel     ``rec_valid_o``, ``rec_o`` (``zq_record_t``)
                              map array, ``check_count_i``,               exactly ``ZqTaggerLatency`` cycles after the
                              ``data_count_i``, ``timeout_i``,            point; ``close_valid_o``, ``close_o``
                              ``round_start_i``, ``restart_i``, epoch     (``zq_close_t``), ``close_mask_o`` (256-bit
                              state (``active_bank_i``,                   arrival mask by frame position);
                              ``swap_pending_i``, ``swap_reached_i``,     ``base_o``, ``newest_valid_o``,
                              ``r_swap_i``); ADC build:                   ``newest_round_o``, ``held_o``, ``busy_o``,
                              ``out_of_step_clear_i[4]``                  ``bank_select_valid_o``,
                                                                          ``bank_select_o``, counter increments; ADC
                                                                          build: ``out_of_step_set_o[4]``
``zq_epoch``                  ``swap_req_i``, ``restart_i``,              ``active_bank_o``, ``swap_pending_o``,
                              ``newest_valid_i``, ``newest_round_i``,     ``r_swap_o``, ``swap_done_o``,
                              ``base_i``, ``bank_select_valid_i``,        ``swap_reached_o`` (the kept round
                              ``bank_select_i``, ``bank_busy_i[1:0]``     condition)
``zq_param_bank``             datapath read (``rd_valid_i``,              ``rd_param_o`` (``zq_param_set_t``) two cycles
                              ``rd_bank_i``, ``rd_channel_i``); firmware  after the read; ``fw_rdata_o`` two cycles after
                              port to the shadow bank (``fw_req_i``,      a firmware read, held until the
                              ``fw_we_i``, ``fw_channel_i``,              next firmware read
                              ``fw_state_i``, ``fw_wdata_i``)
``zq_lane``                   ``rec_valid_i``, ``rec_i``, parameter       ``res_valid_o``, ``res_o`` (``zq_result_t``)
                              read data                                   exactly ``ZqLaneLatency`` cycles later;
                                                                          ``bank_busy_o[1:0]``, ``busy_o``
``zq_feedback``               ``res_valid_i``, ``res_i``                  ``fb_o``, one register
``zq_detector_assembler``     ``res_valid_i``, ``res_i``,                 ``m_axis_det`` request, ``emit_round_o``,
                              ``close_valid_i``, ``close_i``,             ``busy_o``, counter increments
                              ``close_mask_i``, ``check_count_i``,
                              ``data_count_i``, ``depth_i``,
                              ``round_start_i``, ``restart_i``,
                              ``m_axis_det`` response
``zq_cal_stats``              ``res_valid_i``, ``res_i`` (the stream of   ``status_o`` (``zq_stats_status_t``), read answer
                              ``zq_feedback``), ``ctrl_i``                ``rd_rsp_o`` (``zq_stat_rd_rsp_t``) one or more
                              (``zq_stats_ctrl_t``), firmware read        cycles after the request, counter increments
                              ``rd_req_i`` (``zq_stat_rd_req_t``)
``zq_regfile``                AXI4-Lite request, status, counter          AXI4-Lite response, control and static
                              increments (``zq_counter_inc_t``),          configuration, ``restart_o``, ``swap_req_o``,
                              parameter read data, statistics status      firmware parameter port, statistics settings
                              and read answer; ADC build:                 and read request; ADC build:
                              ``out_of_step_set_i[4]``                    ``out_of_step_clear_o[4]``
============================  ==========================================  =================================================

A closed round is handed over in the cycle its ``close_o`` is valid, with its
arrival mask. The assembler delays the handover by the lane latency plus one
cycle, so every record of the round has reached its slot before the round
waits. Counter increments are one ``zq_inc_t`` per counter, summed by the
register file; each counter has exactly one source.

The register file changes the statistics settings at the edge that raises the
write response. ``zq_cal_stats`` applies them to the records it sees from that
cycle on, which are exactly the records whose feedback cycle is later, because
``zq_feedback`` adds one register. A clear or an arm is a one-cycle pulse of
``ctrl_i`` in that first response cycle.

Memory and FIFO wrappers
~~~~~~~~~~~~~~~~~~~~~~~~

Every RAM sits behind ``zq_ram_1p`` or ``zq_ram_1r1w``. Arrays of more than
4,096 bits map to the ASAP7 fakeram (single-port) and fakeregfile (1R1W with a
bit write mask) macros, and smaller arrays stay in flops.

* Read data appears the cycle after the read request and holds until the next
  read. The array is not reset.
* A read and a write of the same 1R1W word in one cycle return the old data.
* ``zq_fifo`` is first-word fall-through. ``in_ready_o`` is not full and
  ``out_valid_o`` is not empty, both straight from registers. A full FIFO takes
  a new entry the cycle after a pop. ``clear_i`` empties it and drops a push of
  the same cycle.
