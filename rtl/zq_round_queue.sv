// Handover delay, waiting rounds, drops and output credits of the detector assembler.
module zq_round_queue #(
    parameter zq_pkg::zq_cfg_t Cfg = zq_pkg::ZqCfgIq,
    localparam int unsigned BeatW = $clog2(Cfg.out_fifo_depth + 1),
    localparam int unsigned SlotW = $clog2(Cfg.round_slots)
) (
    input logic clk_i,
    input logic rst_ni,

    // handover from the tagger
    input logic              close_valid_i,
    input zq_pkg::zq_close_t close_i,

    // static configuration
    input logic              [zq_pkg::ZqCountW-1:0] check_count_i,
    input logic              [zq_pkg::ZqCountW-1:0] data_count_i,
    input logic              [zq_pkg::ZqDepthW-1:0] depth_i,
    input zq_pkg::zq_round_t                        round_start_i,
    input logic                                     restart_i,

    // jobs to the emitter: an optional gap frame, then an optional frame
    output logic                                     job_valid_o,
    input  logic                                     job_ready_i,
    input  logic                                     head_done_i,
    output logic                                     job_gap_o,
    output zq_pkg::zq_round_t                        job_gap_first_o,
    output zq_pkg::zq_round_t                        job_gap_last_o,
    output logic              [zq_pkg::ZqRoundW-1:0] job_gap_rounds_o,
    output logic                                     job_frame_o,
    output zq_pkg::zq_round_t                        job_round_o,
    output logic              [           SlotW-1:0] job_slot_o,
    output logic                                     job_final_o,
    output logic              [zq_pkg::ZqCountW-1:0] job_count_o,
    output logic              [           BeatW-1:0] job_beats_o,
    output logic              [zq_pkg::ZqCountW-1:0] job_arrived_o,

    // output FIFO: beats leaving, its fill and the decoder's ready, the last two for checks
    input logic             beat_pop_i,
    input logic [BeatW-1:0] out_count_i,
    input logic             out_ready_i,

    output zq_pkg::zq_round_t next_emit_o,
    output logic              dropped_o,
    output logic              busy_o
);

  import zq_pkg::*;

  localparam int unsigned DelayStages = ZqLaneLatency + 1;
  localparam int unsigned WaitDepth = 32;
  localparam int unsigned WaitCntW = $clog2(WaitDepth + 1);
  localparam int unsigned OutBeats = Cfg.out_fifo_depth;
  localparam int unsigned ProgressBound = OutBeats + 12;
  localparam int unsigned ProgressW = $clog2(ProgressBound + 1);

  // HANDOVER DELAY
  // Records reach their slot up to the lane latency after the handover, plus one register
  // in the round buffer. The token is held back that long before it can wait.
  logic [DelayStages-1:0] delay_valid_q;
  zq_close_t delay_token_q[DelayStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
    end else if (restart_i) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[DelayStages-2:0], close_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    delay_token_q[0] <= close_i;
    for (int unsigned i = 1; i < DelayStages; i++) begin
      delay_token_q[i] <= delay_token_q[i-1];
    end
  end

  // ROUNDS PER TOKEN
  // Sized one stage before the token leaves the delay, so the gap count adds registers only.
  // A skip names at most 2^15 rounds, so its size cannot wrap.
  logic sized_skip;
  logic [ZqRoundW-1:0] sized_span;
  logic [ZqRoundW-1:0] incoming_rounds_q;

  assign sized_skip = delay_token_q[DelayStages-2].kind == ZqCloseSkip;
  assign sized_span = delay_token_q[DelayStages-2].last - delay_token_q[DelayStages-2].round;

  always_ff @(posedge clk_i) begin
    incoming_rounds_q <= sized_skip ? sized_span + ZqRoundW'(1) : ZqRoundW'(1);
  end

  // WAITING ROUNDS
  // The oldest token waits in a register, so the head decision starts from flops and not from
  // the FIFO read mux. A second register takes a token that arrives while the FIFO is empty,
  // which keeps the FIFO push independent of the decision.
  localparam int unsigned BodyDepth = WaitDepth - 1;
  localparam int unsigned BodyCntW = $clog2(BodyDepth + 1);

  typedef struct packed {
    zq_close_t           token;
    logic [ZqRoundW-1:0] rounds;
  } waiting_t;

  logic wait_push;
  logic wait_pop;
  zq_close_t incoming;
  logic head_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  zq_close_t head_q;  // the round buffer checks the generation
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ZqRoundW-1:0] head_rounds_q;
  logic second_valid_q;
  zq_close_t second_q;
  logic [ZqRoundW-1:0] second_rounds_q;
  logic [WaitCntW-1:0] wait_count;
  logic [WaitCntW-1:0] wait_rounds_q;

  logic body_push;
  logic body_push_ready;
  logic body_valid;
  logic body_pop;
  waiting_t body_in;
  waiting_t body_out;
  zq_close_t body_head;
  logic [BodyCntW-1:0] body_count;
  logic head_load;
  logic second_fill;

  assign wait_push = delay_valid_q[DelayStages-1];
  assign incoming = delay_token_q[DelayStages-1];
  assign head_load = !head_valid_q || wait_pop;
  assign second_fill = wait_push && head_valid_q && !second_valid_q && !body_valid;
  assign body_push = wait_push && (second_valid_q || body_valid);
  assign body_pop = head_load && !second_valid_q && body_valid;
  assign wait_count = WaitCntW'(head_valid_q) + WaitCntW'(second_valid_q) + WaitCntW'(body_count);
  assign body_in = '{token: incoming, rounds: incoming_rounds_q};
  assign body_head = body_out.token;

  zq_fifo #(
      .T    (waiting_t),
      .Depth(BodyDepth)
  ) u_waiting (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (restart_i),
      .in_valid_i (body_push),
      .in_ready_o (body_push_ready),
      .in_data_i  (body_in),
      .out_valid_o(body_valid),
      .out_ready_i(body_pop),
      .out_data_o (body_out),
      .count_o    (body_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q   <= 1'b0;
      second_valid_q <= 1'b0;
    end else if (restart_i) begin
      head_valid_q   <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      if (head_load) begin
        head_valid_q <= second_valid_q || body_valid || wait_push;
      end
      second_valid_q <= (second_valid_q || second_fill) && !head_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      if (second_valid_q) begin
        head_q <= second_q;
        head_rounds_q <= second_rounds_q;
      end else if (body_valid) begin
        head_q <= body_head;
        head_rounds_q <= body_out.rounds;
      end else begin
        head_q <= incoming;
        head_rounds_q <= incoming_rounds_q;
      end
    end
    if (second_fill) begin
      second_q <= incoming;
      second_rounds_q <= incoming_rounds_q;
    end
  end

  // FRAME SIZES
  logic [ZqCountW-1:0] count_detector_q;
  logic [ZqCountW-1:0] count_final_q;
  logic [BeatW-1:0] beats_detector_q;
  logic [BeatW-1:0] beats_final_q;
  logic [ZqCountW:0] count_final;

  assign count_final = {1'b0, check_count_i} + {1'b0, data_count_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_detector_q <= '0;
      count_final_q <= '0;
      beats_detector_q <= '0;
      beats_final_q <= '0;
    end else begin
      count_detector_q <= check_count_i;
      count_final_q <= count_final[ZqCountW-1:0];
      beats_detector_q <= BeatW'(({1'b0, check_count_i} + (ZqCountW + 1)'(5)) >> 2);
      beats_final_q <= BeatW'((count_final + (ZqCountW + 1)'(5)) >> 2);
    end
  end

  // ARBITRATION
  // One token leaves the head per cycle: a skip joins the dropped range, a round whose records
  // are all in its slot (head_done_i) is taken when the output has credits for the frame and
  // any pending gap, or else dropped while more than depth_i rounds wait. Skips do not count
  // toward depth_i, and resynchronisations can queue any number of them behind a stalled round,
  // so the head round is dropped at once, complete or not, when the queue is one short of full.
  // The dropped range counts its rounds, as merged skips can outrun serial arithmetic.
  logic gap_pending_q;
  zq_round_t gap_first_q;
  zq_round_t gap_last_q;
  logic [ZqRoundW-1:0] gap_rounds_q;  // saturating
  zq_round_t next_emit_q;
  logic [BeatW-1:0] credits_q;

  logic head_round;
  logic head_short;
  logic head_skip;
  logic [BeatW-1:0] head_beats;
  logic [BeatW-1:0] head_need;
  logic [BeatW:0] need_detector;
  logic [BeatW:0] need_final;
  logic fits_detector;
  logic fits_final;
  logic frame_fits;
  logic gap_fits;
  logic take_job;
  logic gap_job;
  logic take;
  logic gap_alone;
  logic skip;
  logic drop;
  logic crowded;
  logic extend;
  zq_round_t extend_first;
  zq_round_t extend_last;
  logic [BeatW-1:0] credits_kept;
  logic [BeatW-1:0] credits_after_frame;
  logic [BeatW-1:0] credits_after_gap;
  logic round_arrives;
  logic [WaitCntW-1:0] wait_rounds_kept;
  logic [WaitCntW-1:0] wait_rounds_left;
  logic [ZqRoundW:0] gap_rounds_sum;
  logic [ZqRoundW-1:0] gap_rounds_merged;

  // Both frame sizes are checked against the credits ahead of the head read.
  assign need_detector = {1'b0, beats_detector_q} + (BeatW + 1)'(gap_pending_q);
  assign need_final = {1'b0, beats_final_q} + (BeatW + 1)'(gap_pending_q);
  assign fits_detector = need_detector <= (BeatW + 1)'(credits_q);
  assign fits_final = need_final <= (BeatW + 1)'(credits_q);

  assign head_round = head_valid_q && head_q.kind == ZqCloseRound;
  assign head_skip = head_valid_q && head_q.kind == ZqCloseSkip;
  assign head_beats = head_q.final_round ? beats_final_q : beats_detector_q;
  assign head_need = BeatW'(head_q.final_round ? need_final : need_detector);
  assign frame_fits = head_q.final_round ? fits_final : fits_detector;
  assign gap_fits = credits_q != '0;

  assign take_job = head_round && head_done_i && frame_fits;
  assign gap_job = (!head_valid_q || head_short) && gap_pending_q && gap_fits;
  assign job_valid_o = take_job || gap_job;
  assign take = take_job && job_ready_i;
  assign gap_alone = gap_job && job_ready_i;
  assign skip = head_skip;
  assign crowded = wait_count >= WaitCntW'(WaitDepth - 1);
  assign drop = head_round && !take &&
      ((head_done_i && wait_rounds_q > WaitCntW'(depth_i)) || crowded);
  assign wait_pop = skip || take || drop;

  // A pending gap goes alone past a round short of records, unless crowding drops the round now.
  assign head_short = head_round && !head_done_i && !crowded;

  assign extend = skip || drop;
  assign extend_first = head_q.round;
  assign extend_last = skip ? head_q.last : head_q.round;

  assign job_gap_o = gap_pending_q;
  assign job_gap_first_o = gap_first_q;
  assign job_gap_last_o = gap_last_q;
  assign job_gap_rounds_o = gap_rounds_q;
  assign job_frame_o = take_job;
  assign job_round_o = head_q.round;
  assign job_slot_o = head_q.slot;
  assign job_final_o = head_q.final_round;
  assign job_count_o = head_q.final_round ? count_final_q : count_detector_q;
  assign job_beats_o = head_beats;
  assign job_arrived_o = head_q.arrived;

  // Next counts are summed from registers, and the head decision only selects among them.
  assign credits_kept = credits_q + BeatW'(beat_pop_i);
  assign credits_after_frame = credits_kept - head_need;
  assign credits_after_gap = credits_kept - BeatW'(1);
  assign round_arrives = wait_push && incoming.kind == ZqCloseRound;
  assign wait_rounds_kept = wait_rounds_q + WaitCntW'(round_arrives);
  assign wait_rounds_left = wait_rounds_kept - WaitCntW'(1);

  // Gap count, saturating at 65,535
  assign gap_rounds_sum = {1'b0, gap_rounds_q} + {1'b0, head_rounds_q};
  assign gap_rounds_merged = gap_rounds_sum[ZqRoundW] ? '1 : gap_rounds_sum[ZqRoundW-1:0];

  // Round tokens waiting; skips do not count toward depth_i.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_rounds_q <= '0;
    end else if (restart_i) begin
      wait_rounds_q <= '0;
    end else begin
      wait_rounds_q <= (take || drop) ? wait_rounds_left : wait_rounds_kept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_pending_q <= 1'b0;
      gap_first_q <= '0;
      gap_last_q <= '0;
      gap_rounds_q <= '0;
      next_emit_q <= '0;
    end else if (restart_i) begin
      gap_pending_q <= 1'b0;
      next_emit_q   <= round_start_i;
    end else begin
      if (extend) begin
        gap_pending_q <= 1'b1;
        gap_last_q <= extend_last;
        if (gap_pending_q) begin
          gap_rounds_q <= gap_rounds_merged;
        end else begin
          gap_first_q  <= extend_first;
          gap_rounds_q <= head_rounds_q;
        end
        next_emit_q <= extend_last + ZqRoundW'(1);
      end else if (take) begin
        gap_pending_q <= 1'b0;
        next_emit_q   <= head_q.round + ZqRoundW'(1);
      end else if (gap_alone) begin
        gap_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= BeatW'(OutBeats);
    end else begin
      if (take) begin
        credits_q <= credits_after_frame;
      end else if (gap_alone) begin
        credits_q <= credits_after_gap;
      end else begin
        credits_q <= credits_kept;
      end
    end
  end

  assign next_emit_o = next_emit_q;
  assign dropped_o = drop;
  assign busy_o = close_valid_i || (|delay_valid_q) || head_valid_q || gap_pending_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned ShadowW = 32;
  localparam logic [ShadowW-1:0] GapRoundsMax = ShadowW'(2 ** ZqRoundW - 1);
  localparam logic [ZqRoundW-1:0] SerialReach = ZqRoundW'(2 ** (ZqRoundW - 1));

  localparam int unsigned RecordBound = 8192;
  localparam int unsigned RecordBoundW = $clog2(RecordBound + 1);

  logic [BeatW-1:0] credits_used;
  logic [ProgressW-1:0] stall_cycles_q;
  logic [RecordBoundW-1:0] short_cycles_q;
  logic skip_reversed;
  logic [ShadowW-1:0] extend_rounds;
  logic [ShadowW-1:0] gap_shadow_q;
  logic [ShadowW-1:0] gap_expected;
  logic [ZqRoundW-1:0] gap_span;
  logic gap_saturated;

  // Tokens and rounds waiting, counted from the delay line's output and the head's pops alone
  logic [WaitCntW-1:0] held_tokens_q;
  logic [WaitCntW-1:0] held_rounds_q;
  logic drop_allowed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_tokens_q <= '0;
      held_rounds_q <= '0;
    end else if (restart_i) begin
      held_tokens_q <= '0;
      held_rounds_q <= '0;
    end else begin
      held_tokens_q <= held_tokens_q + WaitCntW'(wait_push) - WaitCntW'(wait_pop);
      held_rounds_q <= held_rounds_q + WaitCntW'(round_arrives) - WaitCntW'(take || drop);
    end
  end

  assign drop_allowed = held_tokens_q >= WaitCntW'(WaitDepth - 1) ||
      (head_done_i && held_rounds_q > WaitCntW'(depth_i));

  // Cycles that an offered job has waited for the emitter. The emitter takes a job once at
  // most one beat of the previous job is left, and no job is longer than a final frame and
  // its gap frame.
  logic [BeatW:0] offered_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_cycles_q <= '0;
    end else if (!job_valid_o || job_ready_i) begin
      offered_cycles_q <= '0;
    end else if (offered_cycles_q != '1) begin
      offered_cycles_q <= offered_cycles_q + (BeatW + 1)'(1);
    end
  end

  // Handover order: each token starts at the round after the previous one ends.
  zq_round_t handover_next_q;
  zq_round_t handover_last;

  assign handover_last = close_i.kind == ZqCloseSkip ? close_i.last : close_i.round;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handover_next_q <= '0;
    end else if (restart_i) begin
      handover_next_q <= round_start_i;
    end else if (close_valid_i) begin
      handover_next_q <= handover_last + ZqRoundW'(1);
    end
  end

  assign credits_used = take ? head_need : BeatW'(gap_alone);
  assign skip_reversed = round_diff(head_q.last, head_q.round) < 0;

  // Unsaturated count of the pending range, summed from the head tokens' own rounds.
  assign extend_rounds = ShadowW'(zq_round_t'(extend_last - extend_first)) + ShadowW'(1);
  assign gap_saturated = gap_shadow_q >= GapRoundsMax;
  assign gap_expected = gap_saturated ? GapRoundsMax : gap_shadow_q;
  assign gap_span = gap_last_q - gap_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_shadow_q <= '0;
    end else if (extend) begin
      gap_shadow_q <= (gap_pending_q ? gap_shadow_q : '0) + extend_rounds;
    end
  end

  // Cycles that a round has waited at the head while the decoder was ready.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_cycles_q <= '0;
    end else if (!head_round || !head_done_i || wait_pop || !out_ready_i) begin
      stall_cycles_q <= '0;
    end else if (stall_cycles_q != '1) begin
      stall_cycles_q <= stall_cycles_q + ProgressW'(1);
    end
  end

  // Cycles that the head round has waited for its records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      short_cycles_q <= '0;
    end else if (!head_round || head_done_i || wait_pop) begin
      short_cycles_q <= '0;
    end else if (short_cycles_q != '1) begin
      short_cycles_q <= short_cycles_q + RecordBoundW'(1);
    end
  end

  a_wait_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(body_push && !body_push_ready))
  else $error("zq_round_queue: waiting FIFO overflow");

  a_head_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((second_valid_q || body_valid) && !head_valid_q))
  else $error("zq_round_queue: tokens wait behind an empty head");

  a_wait_rounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_rounds_q <= wait_count)
  else $error("zq_round_queue: %0d rounds counted, %0d tokens held", wait_rounds_q, wait_count);

  a_head_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wait_pop && head_q.round != next_emit_q))
  else $error("zq_round_queue: token for round %0d, next round is %0d", head_q.round, next_emit_q);

  a_skip_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(skip && skip_reversed))
  else $error("zq_round_queue: skip range %0d..%0d reversed", head_q.round, head_q.last);

  a_gap_rounds_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(gap_pending_q && gap_rounds_q == '0))
  else
    $error(
        "zq_round_queue: gap range %0d..%0d counts no round",
        $sampled(
            gap_first_q
        ),
        $sampled(
            gap_last_q
        )
    );

  a_gap_rounds_saturate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(gap_pending_q && ShadowW'(gap_rounds_q) != gap_expected))
  else
    $error(
        "zq_round_queue: gap range counts %0d rounds, expected %0d",
        $sampled(
            gap_rounds_q
        ),
        $sampled(
            gap_expected
        )
    );

  a_gap_rounds_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(gap_pending_q && !gap_saturated && gap_span < SerialReach &&
        gap_rounds_q != gap_span + ZqRoundW'(1)))
  else
    $error(
        "zq_round_queue: gap range %0d..%0d counts %0d rounds",
        $sampled(
            gap_first_q
        ),
        $sampled(
            gap_last_q
        ),
        $sampled(
            gap_rounds_q
        )
    );

  a_gap_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(gap_pending_q && gap_last_q + ZqRoundW'(1) != next_emit_q))
  else
    $error(
        "zq_round_queue: dropped range %0d..%0d not behind round %0d",
        gap_first_q,
        gap_last_q,
        next_emit_q
    );

  a_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_q <= BeatW'(OutBeats))
  else $error("zq_round_queue: %0d credits exceed the output FIFO", credits_q);

  a_credits_cover_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {1'b0, credits_q} + {1'b0, out_count_i} <= (BeatW + 1)'(OutBeats))
  else $error("zq_round_queue: %0d credits and %0d beats held", credits_q, out_count_i);

  a_credits_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_used <= credits_q)
  else $error("zq_round_queue: %0d credits used, %0d held", credits_used, credits_q);

  a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stall_cycles_q < ProgressW'(ProgressBound))
  else
    $error(
        "zq_round_queue: round %0d waited %0d cycles with the output ready",
        head_q.round,
        ProgressBound
    );

  a_records_arrive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      short_cycles_q < RecordBoundW'(RecordBound))
  else
    $error(
        "zq_round_queue: round %0d has waited %0d cycles for its records", head_q.round, RecordBound
    );

  a_drop_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop |-> !take && drop_allowed)
  else
    $error(
        "zq_round_queue: round %0d dropped with %0d rounds and %0d tokens waiting",
        head_q.round,
        held_rounds_q,
        held_tokens_q
    );

  a_drop_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop |-> head_round && !gap_alone && head_q.round == next_emit_q)
  else $error("zq_round_queue: round %0d dropped ahead of round %0d", head_q.round, next_emit_q);

  a_held_tokens :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_tokens_q == wait_count && held_rounds_q == wait_rounds_q)
  else $error("zq_round_queue: %0d tokens held, %0d counted", wait_count, held_tokens_q);

  a_job_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offered_cycles_q <= {1'b0, beats_final_q})
  else $error("zq_round_queue: job offered for %0d cycles", offered_cycles_q);

  a_handover_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_valid_i |-> close_i.round == handover_next_q)
  else
    $error(
        "zq_round_queue: token for round %0d handed over, round %0d expected",
        close_i.round,
        handover_next_q
    );

  a_restart_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(restart_i && busy_o))
  else $error("zq_round_queue: restart while rounds are in flight");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
