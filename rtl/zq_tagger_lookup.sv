// Lookup stage of the shot tagger: map entry and window distances.
module zq_tagger_lookup
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgIq,
    localparam int unsigned Held = Cfg.held_rounds,
    localparam int unsigned CtxW = $clog2(Held),
    localparam int unsigned DeadlineW = ZqTimeoutW + 1,
    localparam int unsigned Groups = (Cfg.build == ZqBuildAdc) ? ZqFeedlines : 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                point_valid_i,
    input  zq_point_t                           point_i,
    input  zq_entry_info_t                      info_i,
    input  zq_map_entry_t    [Cfg.channels-1:0] map_i,
    input  logic             [      ZqPosW-1:0] check_count_i,
    input  logic             [     ZqTimeW-1:0] time_i,
    input  logic             [   DeadlineW-1:0] point_deadline_i,
    // window, and the entries in the read and decide stages
    input  zq_round_t                           window_base_i,
    input  zq_round_t                           next_i,
    input  zq_round_t                           read_round_i,
    input  logic                                decide_mapped_i,
    input  logic                                decide_lead_i,
    input  logic             [      Groups-1:0] decide_group_i,
    input  zq_round_t        [      Groups-1:0] oor_round_i,
    output logic                                lookup_valid_o,
    output zq_tag_entry_t                       lookup_o,
    output zq_round_t                           lookup_round_o,
    output logic             [        Held-1:0] lookup_ctx_o,
    output logic             [   DeadlineW-1:0] lookup_deadline_o,
    output zq_tag_distance_t                    distance_o
);

  localparam int unsigned ChanIdxW = $clog2(Cfg.channels);

  typedef logic [Held-1:0] ctx_vec_t;
  typedef logic [DeadlineW-1:0] deadline_t;

  typedef logic [Groups-1:0] group_t;

  function automatic logic one_step(zq_round_t distance);
    return (distance == '0) || (distance == zq_round_t'(1));
  endfunction

  // Channel group, one-hot: the feedline in the ADC build, one group in the IQ build.
  function automatic group_t group_of(logic [$clog2(ZqFeedlines)-1:0] feedline);
    if (Groups == 1) return group_t'(1);
    return group_t'(1) << feedline;
  endfunction

  zq_tag_entry_t lookup_d;
  zq_tag_entry_t lookup_q;
  logic lookup_valid_q;
  zq_map_entry_t map_entry;
  logic channel_ok;
  logic map_unused;
  zq_tag_distance_t distance_d;
  zq_tag_distance_t distance_q;
  deadline_t lookup_deadline_q;
  zq_round_t point_round;
  logic oor_moves;
  logic [ZqTimeW-1:0] entry_time;
  logic entry_bank;
  logic entry_overrun;
  logic entry_swap_late;
  logic entry_far;
  logic entry_lead;
  group_t point_group;
  zq_round_t stored_round;

  // Copy of the round for the next point's distances, as the original also indexes the context
  // state and carries a heavy load.
  (* keep *) zq_round_t lookup_round_q;

  // Context of the lookup round, decoded a stage early for the arrival mask read, so that the
  // read stage does not decode it behind the heavily loaded round bits of lookup_q.
  (* keep *) ctx_vec_t lookup_ctx_q;

  // CHANNEL MAP
  if (Cfg.channels == (1 << ZqChannelW)) begin : g_all_channels
    assign map_entry  = map_i[point_i.channel];
    assign channel_ok = 1'b1;
  end else begin : g_some_channels
    assign map_entry  = map_i[point_i.channel[ChanIdxW-1:0]];
    assign channel_ok = point_i.channel[ZqChannelW-1:ChanIdxW] == '0;
  end

  assign map_unused = ^map_entry.reserved;

  always_comb begin
    lookup_d.point = point_i;
    lookup_d.mapped = map_entry.enable && channel_ok;
    lookup_d.role = map_entry.role;
    lookup_d.qubit = map_entry.qubit;
    lookup_d.position = map_entry.index;
    if (map_entry.role == ZqRoleData) begin
      lookup_d.position = map_entry.index + check_count_i[ZqPosW-1:0];
    end
    lookup_d.shot = '0;
    lookup_d.timestamp = entry_time;
    lookup_d.bank = entry_bank;
    lookup_d.swap_late = entry_swap_late;
    lookup_d.overrun = entry_overrun;
    lookup_d.far_trigger = entry_far;
    lookup_d.lead = entry_lead;
  end

  // ENTRY INFORMATION
  // The ADC build takes the timestamp, bank and verdicts from the trigger of the entry.
  if (Cfg.build == ZqBuildAdc) begin : g_adc_info
    logic unused_time;

    assign entry_time = info_i.timestamp;
    assign entry_bank = info_i.bank;
    assign entry_swap_late = info_i.swap_late;
    assign entry_overrun = info_i.overrun;
    assign entry_far = info_i.out_of_range;
    assign entry_lead = info_i.lead;
    assign unused_time = ^time_i;
  end else begin : g_iq_info
    logic unused_info;

    assign entry_time = time_i;
    assign entry_bank = 1'b0;
    assign entry_swap_late = 1'b0;
    assign entry_overrun = 1'b0;
    assign entry_far = 1'b0;
    assign entry_lead = 1'b1;
    assign unused_info = ^info_i;
  end

  // DISTANCES
  // Window as the read stage will see it, before the entry now deciding has acted on it. The
  // read stage picks the distance that matches what that entry did. A restart never meets a
  // point in flight (a_restart_idle), so it is left out here.
  assign point_round = point_i.round;
  assign point_group = group_of(point_i.channel[ZqToneW+:$clog2(ZqFeedlines)]);

  // The pending round of a group moves with every mapped lead entry of the group, whatever its
  // status, so the entry deciding now is forwarded by its group alone.
  assign oor_moves   = decide_mapped_i && decide_lead_i && (decide_group_i == point_group);

  always_comb begin
    stored_round = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      stored_round |= oor_round_i[g] & {ZqRoundW{point_group[g]}};
    end
  end

  always_comb begin
    distance_d.base = point_round - window_base_i;
    distance_d.base_ahead = point_round + ~window_base_i;
    distance_d.base_ahead2 = point_round - window_base_i - zq_round_t'(2);
    distance_d.decide = point_round + ~read_round_i;
    distance_d.decide_ahead = point_round - read_round_i - zq_round_t'(2);
    distance_d.next = point_round - next_i;

    // the round deciding next cycle
    if (lookup_valid_q) begin
      distance_d.last = point_round + ~lookup_round_q;
      distance_d.last_same = point_round == lookup_round_q;
      distance_d.chain_last = one_step(point_round - lookup_round_q);
      distance_d.same_group_last = group_of(lookup_q.point.channel[ZqToneW+:$clog2(ZqFeedlines)]) ==
          point_group;
    end else begin
      distance_d.last = distance_d.decide;
      distance_d.last_same = point_round == read_round_i;
      distance_d.chain_last = one_step(point_round - read_round_i);
      distance_d.same_group_last = decide_group_i == point_group;
    end

    if (oor_moves) begin
      distance_d.chain_stored = one_step(point_round - read_round_i);
    end else begin
      distance_d.chain_stored = one_step(point_round - stored_round);
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= point_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (point_valid_i) begin
      lookup_q <= lookup_d;
      lookup_round_q <= point_round;
      lookup_ctx_q <= ctx_vec_t'(1) << point_round[CtxW-1:0];
      lookup_deadline_q <= point_deadline_i;
      distance_q <= distance_d;
    end
  end

  // OUTPUTS
  assign lookup_valid_o = lookup_valid_q;
  assign lookup_o = lookup_q;
  assign lookup_round_o = lookup_round_q;
  assign lookup_ctx_o = lookup_ctx_q;
  assign lookup_deadline_o = lookup_deadline_q;
  assign distance_o = distance_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  a_lookup_round :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_valid_q |-> lookup_round_q == lookup_q.point.round)
  else $error("zq_tagger_lookup: copy of the lookup round disagrees");

  a_lookup_ctx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_valid_q |-> lookup_ctx_q == ctx_vec_t'(1) << lookup_q.point.round[CtxW-1:0])
  else $error("zq_tagger_lookup: decoded lookup context and round disagree");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
