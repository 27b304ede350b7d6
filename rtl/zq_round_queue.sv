// Handover delay, waiting rounds, drops and output credits of the detector assembler.
module zq_round_queue #(
    parameter zq_pkg::zq_cfg_t Cfg = zq_pkg::ZqCfgIq,
    localparam int unsigned BeatW = $clog2(Cfg.out_fifo_depth + 1)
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
    output logic                                     job_gap_o,
    output zq_pkg::zq_round_t                        job_gap_first_o,
    output zq_pkg::zq_round_t                        job_gap_last_o,
    output logic                                     job_frame_o,
    output zq_pkg::zq_round_t                        job_round_o,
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
  localparam int unsigned ProgressBound = 2 * OutBeats + 64;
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

  // WAITING ROUNDS
  logic wait_push;
  logic wait_push_ready;
  logic wait_pop;
  logic head_valid;
  zq_close_t head;
  logic [WaitCntW-1:0] wait_count;
  logic [WaitCntW-1:0] wait_rounds_q;

  assign wait_push = delay_valid_q[DelayStages-1];

  zq_fifo #(
      .T    (zq_close_t),
      .Depth(WaitDepth)
  ) u_waiting (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (restart_i),
      .in_valid_i (wait_push),
      .in_ready_o (wait_push_ready),
      .in_data_i  (delay_token_q[DelayStages-1]),
      .out_valid_o(head_valid),
      .out_ready_i(wait_pop),
      .out_data_o (head),
      .count_o    (wait_count)
  );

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
  // One token leaves the head per cycle: a skip joins the dropped range, a round is taken
  // when the output has credits for the whole frame and any pending gap, and otherwise a
  // round is dropped while more than depth_i rounds wait. Skips do not count toward
  // depth_i, and repeated resynchronisation can queue any number of them behind a stalled
  // round, so the head round is also dropped when the FIFO is one token short of full.
  logic gap_pending_q;
  zq_round_t gap_first_q;
  zq_round_t gap_last_q;
  zq_round_t next_emit_q;
  logic [BeatW-1:0] credits_q;

  logic head_round;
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
  logic [BeatW-1:0] credits_used;

  // Both frame sizes are checked against the credits ahead of the head read.
  assign need_detector = {1'b0, beats_detector_q} + (BeatW + 1)'(gap_pending_q);
  assign need_final = {1'b0, beats_final_q} + (BeatW + 1)'(gap_pending_q);
  assign fits_detector = need_detector <= (BeatW + 1)'(credits_q);
  assign fits_final = need_final <= (BeatW + 1)'(credits_q);

  assign head_round = head_valid && head.kind == ZqCloseRound;
  assign head_skip = head_valid && head.kind == ZqCloseSkip;
  assign head_beats = head.final_round ? beats_final_q : beats_detector_q;
  assign head_need = BeatW'(head.final_round ? need_final : need_detector);
  assign frame_fits = head.final_round ? fits_final : fits_detector;
  assign gap_fits = credits_q != '0;

  assign take_job = head_round && frame_fits;
  assign gap_job = !head_valid && gap_pending_q && gap_fits;
  assign job_valid_o = take_job || gap_job;
  assign take = take_job && job_ready_i;
  assign gap_alone = gap_job && job_ready_i;
  assign skip = head_skip;
  assign crowded = wait_count >= WaitCntW'(WaitDepth - 1);
  assign drop = head_round && !take && (wait_rounds_q > WaitCntW'(depth_i) || crowded);
  assign wait_pop = skip || take || drop;

  assign extend = skip || drop;
  assign extend_first = head.round;
  assign extend_last = skip ? head.last : head.round;

  assign job_gap_o = gap_pending_q;
  assign job_gap_first_o = gap_first_q;
  assign job_gap_last_o = gap_last_q;
  assign job_frame_o = take_job;
  assign job_round_o = head.round;
  assign job_final_o = head.final_round;
  assign job_count_o = head.final_round ? count_final_q : count_detector_q;
  assign job_beats_o = head_beats;
  assign job_arrived_o = head.arrived;

  assign credits_used = take ? head_need : BeatW'(gap_alone);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_pending_q <= 1'b0;
      gap_first_q <= '0;
      gap_last_q <= '0;
      next_emit_q <= '0;
    end else if (restart_i) begin
      gap_pending_q <= 1'b0;
      next_emit_q   <= round_start_i;
    end else begin
      if (extend) begin
        gap_pending_q <= 1'b1;
        gap_last_q <= extend_last;
        if (!gap_pending_q) begin
          gap_first_q <= extend_first;
        end
        next_emit_q <= extend_last + ZqRoundW'(1);
      end else if (take) begin
        gap_pending_q <= 1'b0;
        next_emit_q   <= head.round + ZqRoundW'(1);
      end else if (gap_alone) begin
        gap_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= BeatW'(OutBeats);
    end else begin
      credits_q <= credits_q - credits_used + BeatW'(beat_pop_i);
    end
  end

  // Round tokens waiting; skips do not count toward depth_i.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_rounds_q <= '0;
    end else if (restart_i) begin
      wait_rounds_q <= '0;
    end else begin
      wait_rounds_q <= wait_rounds_q
          + WaitCntW'(wait_push && delay_token_q[DelayStages-1].kind == ZqCloseRound)
          - WaitCntW'(take || drop);
    end
  end

  assign next_emit_o = next_emit_q;
  assign dropped_o = drop;
  assign busy_o = close_valid_i || (|delay_valid_q) || head_valid || gap_pending_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */
  logic [ProgressW-1:0] stall_cycles_q;
  logic skip_reversed;

  assign skip_reversed = round_diff(head.last, head.round) < 0;

  // Cycles that a round has waited at the head while the decoder was ready.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_cycles_q <= '0;
    end else if (!head_round || wait_pop || !out_ready_i) begin
      stall_cycles_q <= '0;
    end else if (stall_cycles_q != '1) begin
      stall_cycles_q <= stall_cycles_q + ProgressW'(1);
    end
  end

  a_wait_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wait_push && !wait_push_ready))
  else $error("zq_round_queue: waiting FIFO overflow");

  a_wait_rounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_rounds_q <= wait_count)
  else $error("zq_round_queue: %0d rounds counted, %0d tokens held", wait_rounds_q, wait_count);

  a_head_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wait_pop && head.round != next_emit_q))
  else $error("zq_round_queue: token for round %0d, next round is %0d", head.round, next_emit_q);

  a_skip_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(skip && skip_reversed))
  else $error("zq_round_queue: skip range %0d..%0d reversed", head.round, head.last);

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
        head.round,
        ProgressBound
    );

  a_restart_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(restart_i && busy_o))
  else $error("zq_round_queue: restart while rounds are in flight");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
