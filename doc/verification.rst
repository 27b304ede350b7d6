Formal proofs
=============

``make formal`` runs SymbiYosys on small harness modules in ``dv/formal``.
Each harness instantiates the RTL units unchanged, drives their inputs freely
under the rules of the specification, and checks its properties as immediate
assertions, because the proof front end takes no other form. The same rules
are written as concurrent assertions in the RTL and run in every simulation.
A proof that fails, ends undecided or does not finish fails the target.

Round queue and frame emitter
-----------------------------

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
----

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
----------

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
--------------------------------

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
