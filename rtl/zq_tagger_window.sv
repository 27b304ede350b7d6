// Window base and held-round state of the shot tagger.
module zq_tagger_window
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgIq,
    localparam int unsigned Held = Cfg.held_rounds,
    localparam int unsigned CtxW = $clog2(Held),
    localparam int unsigned SpanW = CtxW + 1,
    localparam int unsigned Positions = Cfg.channels,
    localparam int unsigned Groups = (Cfg.build == ZqBuildAdc) ? ZqFeedlines : 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    restart_i,
    input  zq_round_t                               round_start_i,
    // the entry deciding now
    input  logic                                    decide_mapped_i,
    input  logic                                    decide_oor_i,
    input  logic                                    decide_lead_i,
    input  logic      [   Groups-1:0]               decide_group_i,
    input  zq_round_t                               decide_round_i,
    input  zq_round_t                               round_next_i,
    input  logic      [     Held-1:0]               ctx_select_i,
    input  logic      [   ZqPosW-1:0]               position_i,
    input  logic                                    final_round_i,
    input  logic                                    decide_normal_i,
    input  logic                                    complete_i,
    input  logic                                    set_kind_i,
    input  logic      [ ZqCountW-1:0]               count_next_i,
    input  logic                                    opening_i,
    input  logic                                    resync_i,
    input  logic      [     Held-1:0]               opens_i,
    input  logic      [     Held-1:0]               force_close_i,
    // round timers and handover
    input  logic      [     Held-1:0]               timeout_close_i,
    input  logic                                    skip_pending_i,
    // arrival lookup of the read stage
    input  logic      [     Held-1:0]               lookup_ctx_i,
    input  logic      [   ZqPosW-1:0]               lookup_position_i,
    output logic                                    read_arrived_o,
    // expected arrivals, for the checks only
    input  logic      [ ZqCountW-1:0]               expect_check_i,
    input  logic      [ ZqCountW-1:0]               expect_final_i,
    // window
    output zq_round_t                               base_o,
    output zq_round_t                               window_base_o,
    output zq_round_t                               next_o,
    output logic      [    SpanW-1:0]               timer_base_o,
    output logic      [    SpanW-1:0]               timer_next_o,
    output logic      [    SpanW-1:0]               held_count_o,
    output logic                                    newest_valid_o,
    output zq_round_t                               newest_round_o,
    output logic      [   Groups-1:0]               oor_valid_o,
    output zq_round_t [   Groups-1:0]               oor_round_o,
    output logic      [  ZqSlotW-1:0]               slot_offset_o,
    output logic                                    handover_o,
    output logic      [     Held-1:0]               free_o,
    output zq_round_t                               skip_first_o,
    // context state
    output logic      [     Held-1:0]               closed_o,
    output logic      [     Held-1:0]               kind_known_o,
    output logic      [     Held-1:0]               kind_final_o,
    output logic      [     Held-1:0][ZqCountW-1:0] count_o,
    // the oldest held round, for its handover
    output logic      [ ZqCountW-1:0]               base_count_o,
    output logic      [Positions-1:0]               base_mask_o,
    output logic                                    base_final_o
);

  localparam int unsigned PosIdxW = $clog2(Positions);

  typedef logic [Held-1:0] ctx_vec_t;
  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [SpanW-1:0] span_t;
  typedef logic [Positions-1:0] row_t;
  typedef logic [ZqCountW-1:0] count_t;
  typedef logic [ZqSlotW-1:0] slot_t;

  // Positions of enabled channels lie below the channel count, so a build with fewer channels
  // than positions ignores the high bits.
  if (PosIdxW < ZqPosW) begin : g_position_high
    logic unused_position;

    assign unused_position = ^{position_i[ZqPosW-1:PosIdxW], lookup_position_i[ZqPosW-1:PosIdxW]};
  end

  // WINDOW AND CONTEXT STATE
  zq_round_t base_q;
  zq_round_t next_q;
  zq_round_t newest_q;
  logic newest_valid_q;
  ctx_vec_t closed_q;
  ctx_vec_t kind_known_q;
  ctx_vec_t kind_final_q;
  count_t count_q[Held];
  row_t mask_q[Held];

  logic init_q;
  logic resync_q;
  logic [Groups-1:0] oor_valid_q;  // pending out-of-range entry of each channel group
  zq_round_t [Groups-1:0] oor_round_q;
  slot_t slot_offset_q;

  span_t held_count;
  ctx_t base_ctx;
  logic handover;
  ctx_vec_t free;

  // Copies of the window base for the lookup stage's distances, and of the window ends for the
  // timer, apart from the heavy load of the round state.
  (* keep *) zq_round_t window_base_q;
  (* keep *) span_t timer_base_q;
  (* keep *) span_t timer_next_q;

  assign held_count = span_t'(next_q - base_q);
  assign base_ctx   = base_q[CtxW-1:0];
  assign handover   = (held_count != '0) && closed_q[base_ctx] && !skip_pending_i;

  // A resync clears the rows a cycle late, and the read stage masks the stale row meanwhile.
  always_comb begin
    free = {Held{init_q || resync_q || restart_i}};
    if (handover) begin
      free[base_ctx] = 1'b1;
    end
  end

  // ARRIVAL LOOKUP
  always_comb begin
    read_arrived_o = 1'b0;
    for (int unsigned c = 0; c < Held; c++) begin
      read_arrived_o |= lookup_ctx_i[c] && !free[c] && mask_q[c][lookup_position_i[PosIdxW-1:0]];
    end
  end

  // WINDOW UPDATE
  zq_round_t base_d;
  zq_round_t skip_first;
  slot_t slot_offset_d;

  assign skip_first = handover ? base_q + zq_round_t'(1) : base_q;

  // Rounds abandoned by a resync leave their slots to the new rounds: their records are
  // tagged before the resync, so they reach the round buffer ahead of every record of the
  // new rounds, and the new rounds' masks hide what they wrote.
  always_comb begin
    if (restart_i) begin
      slot_offset_d = round_start_i[ZqSlotW-1:0];
    end else if (resync_i) begin
      slot_offset_d = slot_offset_q + round_next_i[ZqSlotW-1:0] - skip_first[ZqSlotW-1:0];
    end else begin
      slot_offset_d = slot_offset_q;
    end
  end

  always_comb begin
    if (restart_i) begin
      base_d = round_start_i;
    end else if (resync_i) begin
      base_d = round_next_i;
    end else if (handover) begin
      base_d = base_q + zq_round_t'(1);
    end else begin
      base_d = base_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      window_base_q <= '0;
      timer_base_q <= '0;
      next_q <= '0;
      timer_next_q <= '0;
      newest_q <= '0;
      newest_valid_q <= 1'b0;
      init_q <= 1'b1;
      resync_q <= 1'b0;
      oor_valid_q <= '0;
      oor_round_q <= '0;
      slot_offset_q <= '0;
    end else begin
      init_q <= 1'b0;
      resync_q <= resync_i;
      base_q <= base_d;
      window_base_q <= base_d;
      timer_base_q <= base_d[SpanW-1:0];
      slot_offset_q <= slot_offset_d;
      if (restart_i) begin
        next_q <= round_start_i;
        timer_next_q <= round_start_i[SpanW-1:0];
        newest_valid_q <= 1'b0;
        oor_valid_q <= '0;
      end else begin
        if (resync_i || opening_i) begin
          next_q <= round_next_i;
          timer_next_q <= round_next_i[SpanW-1:0];
          newest_q <= decide_round_i;
          newest_valid_q <= 1'b1;
        end
        // Any other mapped status and a resync clear every group, and a lead entry out of range
        // becomes its group's pending entry.
        if (decide_mapped_i && (!decide_oor_i || resync_i)) begin
          oor_valid_q <= '0;
        end else if (decide_mapped_i && decide_lead_i) begin
          oor_valid_q <= oor_valid_q | decide_group_i;
        end
        for (int unsigned g = 0; g < Groups; g++) begin
          if (decide_mapped_i && decide_lead_i && decide_group_i[g]) begin
            oor_round_q[g] <= decide_round_i;
          end
        end
      end
    end
  end

  // CONTEXT UPDATE
  for (genvar c = 0; c < Held; c++) begin : g_ctx
    logic mark;

    assign mark = decide_normal_i && ctx_select_i[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        closed_q[c] <= 1'b0;
        kind_known_q[c] <= 1'b0;
        kind_final_q[c] <= 1'b0;
        count_q[c] <= '0;
      end else begin
        if (opens_i[c]) begin
          closed_q[c] <= force_close_i[c] || (mark && complete_i);
        end else if (free[c]) begin
          closed_q[c] <= 1'b0;
        end else if (force_close_i[c] || timeout_close_i[c] || (mark && complete_i)) begin
          closed_q[c] <= 1'b1;
        end

        if (set_kind_i && ctx_select_i[c]) begin
          kind_known_q[c] <= 1'b1;
          kind_final_q[c] <= final_round_i;
        end else if (opens_i[c] || free[c]) begin
          kind_known_q[c] <= 1'b0;
          kind_final_q[c] <= 1'b0;
        end

        if (mark) begin
          count_q[c] <= count_next_i;
        end else if (opens_i[c] || free[c]) begin
          count_q[c] <= '0;
        end
      end
    end

    // Arrival masks are not reset. The first cycle after reset clears them through init_q.
    always_ff @(posedge clk_i) begin
      for (int unsigned p = 0; p < Positions; p++) begin
        if (mark && (position_i[PosIdxW-1:0] == PosIdxW'(p))) begin
          mask_q[c][p] <= 1'b1;
        end else if (free[c]) begin
          mask_q[c][p] <= 1'b0;
        end
      end
    end

    assign count_o[c] = count_q[c];
  end

  // OUTPUTS
  assign base_o = base_q;
  assign window_base_o = window_base_q;
  assign next_o = next_q;
  assign timer_base_o = timer_base_q;
  assign timer_next_o = timer_next_q;
  assign held_count_o = held_count;
  assign newest_valid_o = newest_valid_q;
  assign newest_round_o = newest_q;
  assign oor_valid_o = oor_valid_q;
  assign oor_round_o = oor_round_q;
  assign slot_offset_o = slot_offset_q;
  assign handover_o = handover;
  assign free_o = free;
  assign skip_first_o = skip_first;
  assign closed_o = closed_q;
  assign kind_known_o = kind_known_q;
  assign kind_final_o = kind_final_q;
  assign base_count_o = count_q[base_ctx];
  assign base_mask_o = mask_q[base_ctx];
  assign base_final_o = kind_known_q[base_ctx] && kind_final_q[base_ctx];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */

  // Held contexts by their definition: the rounds from the window base up to the next round.
  ctx_vec_t held_vec;

  always_comb begin
    for (int unsigned i = 0; i < Held; i++) begin
      held_vec[i] = span_t'(ctx_t'(ctx_t'(i) - base_ctx)) < held_count;
    end
  end

  a_timer_base :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timer_base_q == base_q[SpanW-1:0] && timer_next_q == next_q[SpanW-1:0])
  else $error("zq_tagger_window: timer copies of the window ends disagree");

  a_window_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_base_q == base_q)
  else $error("zq_tagger_window: copy of the window base disagrees");

  a_held_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_count <= span_t'(Held))
  else $error("zq_tagger_window: more than %0d rounds held", Held);

  a_open_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      held_vec & ~closed_q
  ) <= Cfg.open_rounds)
  else $error("zq_tagger_window: more than %0d rounds open", Cfg.open_rounds);

  a_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (opens_i & held_vec) == '0)
  else $error("zq_tagger_window: a round opened on a held context");

  a_timeout_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (timeout_close_i & ~held_vec & ~free) == '0)
  else $error("zq_tagger_window: timeout of a round not held");

  a_force_close_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (force_close_i & ~(held_vec | opens_i)) == '0)
  else $error("zq_tagger_window: force-close outside the held rounds");

  a_newest_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      newest_valid_q |-> next_q == newest_q + zq_round_t'(1))
  else $error("zq_tagger_window: newest round and next round disagree");

  a_base_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !restart_i && !resync_i |-> base_d - base_q <= zq_round_t'(1))
  else $error("zq_tagger_window: window base moved backwards or jumped");

  // Arrivals: an open round has fewer than its expected set, a closed one no more.
  count_t expected;
  logic   count_over;

  always_comb begin
    count_over = 1'b0;
    for (int unsigned c = 0; c < Held; c++) begin
      expected = kind_final_q[c] ? expect_final_i : expect_check_i;
      if (held_vec[c] && !kind_known_q[c] && (count_q[c] != '0)) begin
        count_over = 1'b1;
      end
      if (held_vec[c] && kind_known_q[c] &&
          ((count_q[c] > expected) || (!closed_q[c] && (count_q[c] == expected)))) begin
        count_over = 1'b1;
      end
    end
  end

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !count_over)
  else $error("zq_tagger_window: arrival count outside the expected set of its round");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
