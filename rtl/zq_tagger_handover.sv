// Round handover and skip tokens of the shot tagger.
module zq_tagger_handover
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgIq,
    localparam int unsigned Positions = Cfg.channels
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            restart_i,
    input  zq_round_t                       round_start_i,
    // window: the oldest held round and its state
    input  logic                            handover_i,
    input  logic                            resync_i,
    input  zq_round_t                       base_i,
    input  logic            [  ZqSlotW-1:0] slot_offset_i,
    input  zq_round_t                       skip_first_i,
    input  zq_round_t                       decide_round_i,
    input  logic            [ ZqCountW-1:0] base_count_i,
    input  logic            [Positions-1:0] base_mask_i,
    input  logic                            base_final_i,
    input  logic            [ ZqCountW-1:0] expect_check_i,
    input  logic            [ ZqCountW-1:0] expect_final_i,
    // generation in force, taken by every token
    input  zq_gen_t                         generation_i,
    output logic                            skip_pending_o,
    output logic                            close_valid_o,
    output zq_close_t                       close_o,
    output logic            [Positions-1:0] close_mask_o,
    // increments of the timeout, resync and skipped-round counters
    output zq_counter_inc_t                 counter_inc_o
);

  typedef logic [Positions-1:0] row_t;
  typedef logic [ZqCountW-1:0] count_t;
  typedef logic [ZqSlotW-1:0] slot_t;

  // HANDOVER
  logic close_valid_q;
  zq_close_t close_q;
  row_t close_mask_q;
  count_t handover_expected;
  logic skip_pending_q;
  zq_round_t skip_first_q;
  zq_round_t skip_last_q;
  slot_t base_slot;

  // A skip token carries the slot of the first round after its range.
  assign base_slot = base_i[ZqSlotW-1:0] - slot_offset_i;

  assign handover_expected = base_final_i ? expect_final_i : expect_check_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_valid_q  <= 1'b0;
      skip_pending_q <= 1'b0;
    end else begin
      close_valid_q  <= (handover_i || skip_pending_q) && !restart_i;
      skip_pending_q <= resync_i && !restart_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resync_i) begin
      skip_first_q <= skip_first_i;
      skip_last_q  <= decide_round_i;
    end
    close_q.slot <= base_slot;
    close_q.generation <= generation_i;
    if (handover_i) begin
      close_q.kind <= ZqCloseRound;
      close_q.round <= base_i;
      close_q.last <= base_i;
      close_q.final_round <= base_final_i;
      close_q.arrived <= base_count_i;
      close_mask_q <= base_mask_i;
    end else begin
      close_q.kind <= ZqCloseSkip;
      close_q.round <= skip_first_q;
      close_q.last <= skip_last_q;
      close_q.final_round <= 1'b0;
      close_q.arrived <= '0;
      close_mask_q <= '0;
    end
  end

  // COUNTER INCREMENTS
  always_comb begin
    counter_inc_o = '0;
    if (handover_i) begin
      counter_inc_o[ZqCntTimeout] = zq_inc_t'(count_t'(handover_expected - base_count_i));
    end
    if (skip_pending_q) begin
      counter_inc_o[ZqCntResync] = zq_inc_t'(1);
      counter_inc_o[ZqCntSkippedRounds] = zq_inc_t'(skip_last_q - skip_first_q + zq_round_t'(1));
    end
  end

  // OUTPUTS
  assign skip_pending_o = skip_pending_q;
  assign close_valid_o = close_valid_q;
  assign close_o = close_q;
  assign close_mask_o = close_mask_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  logic close_round;
  logic handover_plain;

  assign close_round = close_valid_q && (close_q.kind == ZqCloseRound);
  assign handover_plain = handover_i && !restart_i && !resync_i;

  // Slot expected for the next token: one past a round, or the slot a skip names.
  slot_t slot_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_expected_q <= '0;
    end else if (restart_i) begin
      slot_expected_q <= '0;
    end else if (close_valid_q) begin
      slot_expected_q <= close_q.slot + slot_t'(close_round);
    end
  end

  a_handover_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handover_plain |=> close_round && (close_o.round + zq_round_t'(1) == base_i))
  else $error("zq_tagger_handover: handover out of round order");

  a_skip_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(handover_i && skip_pending_q))
  else $error("zq_tagger_handover: handover and skip in one cycle");

  a_mask_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_round |-> $countones(
      close_mask_q
  ) == int'(close_q.arrived))
  else $error("zq_tagger_handover: arrival mask and count disagree");

  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_valid_q |-> close_q.slot == slot_expected_q)
  else
    $error(
        "zq_tagger_handover: slot %0d, expected %0d",
        $sampled(
            close_q.slot
        ),
        $sampled(
            slot_expected_q
        )
    );

  // Next round a token must start at: handovers and skips cover the rounds without a gap, and the
  // window base sits there whenever no token is on its way.
  zq_round_t token_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_next_q <= '0;
    end else if (restart_i) begin
      token_next_q <= round_start_i;
    end else if (close_valid_q) begin
      token_next_q <= close_q.last + zq_round_t'(1);
    end
  end

  a_token_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_valid_q |-> close_q.round == token_next_q && (close_q.kind == ZqCloseSkip ||
      close_q.last == close_q.round))
  else $error("zq_tagger_handover: handover or skip leaves a gap in the rounds");

  a_base_tokens :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !close_valid_q && !skip_pending_q |-> base_i == token_next_q)
  else $error("zq_tagger_handover: window base moved without a handover or skip");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
