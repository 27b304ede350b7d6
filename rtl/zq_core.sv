// Classifier core of both builds: registers, tagger, epoch, lanes, assembler and statistics.
module zq_core
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgIq,
    parameter type axil_req_t = zq_axil_req_t,
    parameter type axil_rsp_t = zq_axil_rsp_t,
    parameter type axis_req_t = zq_axis_req_t,
    parameter type axis_rsp_t = zq_axis_rsp_t,
    parameter type feedback_t = zq_feedback_t,
    localparam int unsigned Lanes = Cfg.lanes
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  axil_req_t                            s_axil_req_i,
    output axil_rsp_t                            s_axil_rsp_o,
    input  logic                                 point_valid_i,
    input  zq_point_t                            point_i,
    input  zq_entry_info_t                       point_info_i,
    input  logic                                 front_busy_i,
    output logic                                 enable_o,
    output logic                                 restart_o,
    output logic                                 swap_req_o,
    output zq_map_entry_t     [Cfg.channels-1:0] map_o,
    output zq_adc_cfg_t                          adc_cfg_o,
    output zq_kernel_fw_req_t                    kernel_fw_req_o,
    input  zq_kernel_fw_rsp_t                    kernel_fw_rsp_i,
    output logic                                 active_bank_o,
    output logic                                 swap_pending_o,
    output logic                                 swap_reached_o,
    output zq_round_t                            r_swap_o,
    output zq_round_t                            base_o,
    output logic                                 resync_o,
    output zq_round_t                            resync_round_o,
    input  logic                                 trig_newest_valid_i,
    input  zq_round_t                            trig_newest_round_i,
    input  logic                                 trig_bank_select_valid_i,
    input  logic                                 trig_bank_select_i,
    input  logic              [             1:0] trig_bank_busy_i,
    input  logic              [       Lanes-1:0] desc_valid_i,
    input  zq_window_desc_t   [       Lanes-1:0] desc_i,
    input  logic              [       Lanes-1:0] window_valid_i,
    input  zq_window_result_t [       Lanes-1:0] window_i,
    output logic              [       Lanes-1:0] enter_valid_o,
    output logic              [       Lanes-1:0] enter_bank_o,
    output logic              [       Lanes-1:0] enter_overrun_o,
    output axis_req_t                            m_axis_det_req_o,
    input  axis_rsp_t                            m_axis_det_rsp_i,
    output feedback_t         [       Lanes-1:0] fb_o
);

  localparam int unsigned MaskW = 2 ** ZqPosW;

  // CONFIGURATION
  logic enable;
  logic restart;
  logic swap_req;
  zq_round_t round_start;
  logic [ZqTimeoutW-1:0] timeout;
  logic [ZqDepthW-1:0] depth;
  zq_map_entry_t [Cfg.channels-1:0] channel_map;
  logic [ZqCountW-1:0] check_count;
  logic [ZqCountW-1:0] data_count;

  // EPOCH
  logic active_bank;
  logic swap_pending;
  logic swap_reached;
  zq_round_t r_swap;
  logic swap_done;
  logic newest_valid;
  zq_round_t newest_round;
  logic bank_select_valid;
  logic bank_select;
  logic [1:0] bank_busy;

  // TAGGER
  logic rec_valid;
  zq_record_t rec;
  logic close_valid;
  zq_close_t close_token;
  logic [MaskW-1:0] close_mask;
  zq_round_t base;
  logic tagger_newest_valid;
  zq_round_t tagger_newest_round;
  logic tagger_held;
  logic tagger_busy;
  logic tagger_bank_select_valid;
  logic tagger_bank_select;
  logic [ZqFeedlines-1:0] out_of_step_set;
  logic [ZqFeedlines-1:0] out_of_step_clear;

  // LANES
  logic fw_req;
  logic fw_we;
  logic [ZqChannelW-1:0] fw_channel;
  logic [1:0] fw_state;
  logic [ZqParamW-1:0] fw_wdata;
  logic [ZqParamW-1:0] fw_rdata;
  logic res_valid;
  zq_result_t res;
  logic lanes_busy;

  // ASSEMBLER AND STATISTICS
  zq_round_t emit_round;
  logic assembler_busy;
  zq_stats_ctrl_t stats_ctrl;
  zq_stats_status_t stats_status;
  zq_stat_rd_req_t stats_rd_req;
  zq_stat_rd_rsp_t stats_rd_rsp;

  // STATUS AND COUNTERS
  logic drained_q;
  zq_counter_inc_t tagger_inc;
  zq_counter_inc_t epoch_inc;
  zq_counter_inc_t assembler_inc;
  zq_counter_inc_t lane_inc;
  zq_counter_inc_t stats_inc;
  zq_counter_inc_t counter_inc;

  assign enable_o = enable;
  assign restart_o = restart;
  assign swap_req_o = swap_req;
  assign map_o = channel_map;
  assign active_bank_o = active_bank;
  assign swap_pending_o = swap_pending;
  assign swap_reached_o = swap_reached;
  assign r_swap_o = r_swap;
  assign base_o = base;

  // REGISTER FILE
  zq_regfile #(
      .Cfg(Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regfile (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .axil_req_i         (s_axil_req_i),
      .axil_rsp_o         (s_axil_rsp_o),
      .drained_i          (drained_q),
      .swap_pending_i     (swap_pending),
      .active_bank_i      (active_bank),
      .r_swap_i           (r_swap),
      .base_i             (base),
      .emit_round_i       (emit_round),
      .counter_inc_i      (counter_inc),
      .fw_req_o           (fw_req),
      .fw_we_o            (fw_we),
      .fw_channel_o       (fw_channel),
      .fw_state_o         (fw_state),
      .fw_wdata_o         (fw_wdata),
      .fw_rdata_i         (fw_rdata),
      .enable_o           (enable),
      .restart_o          (restart),
      .swap_req_o         (swap_req),
      .round_start_o      (round_start),
      .timeout_o          (timeout),
      .depth_o            (depth),
      .map_o              (channel_map),
      .check_count_o      (check_count),
      .data_count_o       (data_count),
      .stats_ctrl_o       (stats_ctrl),
      .stats_status_i     (stats_status),
      .stats_rd_req_o     (stats_rd_req),
      .stats_rd_rsp_i     (stats_rd_rsp),
      .adc_cfg_o          (adc_cfg_o),
      .kernel_fw_o        (kernel_fw_req_o),
      .kernel_fw_i        (kernel_fw_rsp_i),
      .out_of_step_set_i  (out_of_step_set),
      .out_of_step_clear_o(out_of_step_clear)
  );

  // SHOT TAGGER
  zq_shot_tagger #(
      .Cfg(Cfg)
  ) u_tagger (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .point_valid_i      (point_valid_i),
      .point_i            (point_i),
      .info_i             (point_info_i),
      .map_i              (channel_map),
      .check_count_i      (check_count),
      .data_count_i       (data_count),
      .timeout_i          (timeout),
      .round_start_i      (round_start),
      .restart_i          (restart),
      .active_bank_i      (active_bank),
      .swap_pending_i     (swap_pending),
      .swap_reached_i     (swap_reached),
      .r_swap_i           (r_swap),
      .rec_valid_o        (rec_valid),
      .rec_o              (rec),
      .close_valid_o      (close_valid),
      .close_o            (close_token),
      .close_mask_o       (close_mask),
      .base_o             (base),
      .newest_valid_o     (tagger_newest_valid),
      .newest_round_o     (tagger_newest_round),
      .held_o             (tagger_held),
      .busy_o             (tagger_busy),
      .bank_select_valid_o(tagger_bank_select_valid),
      .bank_select_o      (tagger_bank_select),
      .resync_o           (resync_o),
      .resync_round_o     (resync_round_o),
      .out_of_step_clear_i(out_of_step_clear),
      .out_of_step_set_o  (out_of_step_set),
      .counter_inc_o      (tagger_inc)
  );

  // EPOCH
  zq_epoch #(
      .Cfg(Cfg)
  ) u_epoch (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .swap_req_i         (swap_req),
      .restart_i          (restart),
      .newest_valid_i     (newest_valid),
      .newest_round_i     (newest_round),
      .base_i             (base),
      .bank_select_valid_i(bank_select_valid),
      .bank_select_i      (bank_select),
      .bank_busy_i        (bank_busy),
      .active_bank_o      (active_bank),
      .swap_pending_o     (swap_pending),
      .swap_reached_o     (swap_reached),
      .r_swap_o           (r_swap),
      .swap_done_o        (swap_done),
      .counter_inc_o      (epoch_inc)
  );

  // LANES
  if (Cfg.build == ZqBuildAdc) begin : g_adc
    // Rounds are opened and banks chosen at trigger acceptance, ahead of the tagger, and a bank is
    // in use until the trigger path and the front ends release it.
    logic unused_tagger_epoch;

    assign unused_tagger_epoch = ^{
        tagger_newest_valid,
        tagger_newest_round,
        tagger_bank_select_valid,
        tagger_bank_select
    };
    assign newest_valid = trig_newest_valid_i;
    assign newest_round = trig_newest_round_i;
    assign bank_select_valid = trig_bank_select_valid_i;
    assign bank_select = trig_bank_select_i;
    assign bank_busy = trig_bank_busy_i;

    zq_adc_lanes #(
        .Cfg(Cfg),
        .feedback_t(feedback_t)
    ) u_lanes (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .active_bank_i  (active_bank),
        .rec_valid_i    (rec_valid),
        .rec_i          (rec),
        .desc_valid_i   (desc_valid_i),
        .desc_i         (desc_i),
        .res_valid_i    (window_valid_i),
        .res_i          (window_i),
        .fw_req_i       (fw_req),
        .fw_we_i        (fw_we),
        .fw_channel_i   (fw_channel),
        .fw_state_i     (fw_state),
        .fw_wdata_i     (fw_wdata),
        .fw_rdata_o     (fw_rdata),
        .fb_o           (fb_o),
        .res_valid_o    (res_valid),
        .res_o          (res),
        .enter_valid_o  (enter_valid_o),
        .enter_bank_o   (enter_bank_o),
        .enter_overrun_o(enter_overrun_o),
        .busy_o         (lanes_busy)
    );
  end else begin : g_iq
    // The tagger opens rounds and chooses banks, and the lane holds a bank while it reads it.
    logic unused_trigger_path;

    assign unused_trigger_path = ^{
        trig_newest_valid_i,
        trig_newest_round_i,
        trig_bank_select_valid_i,
        trig_bank_select_i,
        trig_bank_busy_i,
        desc_valid_i,
        desc_i,
        window_valid_i,
        window_i
    };
    assign newest_valid = tagger_newest_valid;
    assign newest_round = tagger_newest_round;
    assign bank_select_valid = tagger_bank_select_valid;
    assign bank_select = tagger_bank_select;
    assign enter_valid_o = '0;
    assign enter_bank_o = '0;
    assign enter_overrun_o = '0;

    zq_iq_lanes #(
        .Cfg(Cfg),
        .feedback_t(feedback_t)
    ) u_lanes (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .active_bank_i (active_bank),
        .swap_pending_i(swap_pending),
        .rec_valid_i   (rec_valid),
        .rec_i         (rec),
        .fw_req_i      (fw_req),
        .fw_we_i       (fw_we),
        .fw_channel_i  (fw_channel),
        .fw_state_i    (fw_state),
        .fw_wdata_i    (fw_wdata),
        .fw_rdata_o    (fw_rdata),
        .fb_o          (fb_o[0]),
        .res_valid_o   (res_valid),
        .res_o         (res),
        .bank_busy_o   (bank_busy),
        .busy_o        (lanes_busy)
    );
  end

  // DETECTOR ASSEMBLER
  zq_detector_assembler #(
      .Cfg(Cfg)
  ) u_assembler (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .res_valid_i     (res_valid),
      .res_i           (res),
      .close_valid_i   (close_valid),
      .close_i         (close_token),
      .close_mask_i    (close_mask),
      .check_count_i   (check_count),
      .data_count_i    (data_count),
      .depth_i         (depth),
      .round_start_i   (round_start),
      .restart_i       (restart),
      .m_axis_det_req_o(m_axis_det_req_o),
      .m_axis_det_rsp_i(m_axis_det_rsp_i),
      .emit_round_o    (emit_round),
      .busy_o          (assembler_busy),
      .counter_inc_o   (assembler_inc)
  );

  // CALIBRATION STATISTICS
  zq_cal_stats #(
      .Cfg(Cfg)
  ) u_stats (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .res_valid_i  (res_valid),
      .res_i        (res),
      .ctrl_i       (stats_ctrl),
      .status_o     (stats_status),
      .rd_req_i     (stats_rd_req),
      .rd_rsp_o     (stats_rd_rsp),
      .counter_inc_o(stats_inc)
  );

  // LEAK COUNTER
  always_comb begin
    lane_inc = '0;
    lane_inc[ZqCntLeak] = zq_inc_t'(res_valid && res.leak);
  end

  // COUNTER SUM
  // The sum is registered so the counter adders in the register file start from flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_inc <= '0;
    end else begin
      for (int unsigned counter = 0; counter < ZqCounters; counter++) begin
        counter_inc[counter] <= tagger_inc[counter] + epoch_inc[counter] + assembler_inc[counter]
            + lane_inc[counter] + stats_inc[counter];
      end
    end
  end

  // DRAIN STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= 1'b1;
    end else begin
      drained_q <= !enable && !front_busy_i && !point_valid_i && !tagger_busy && !tagger_held &&
          !lanes_busy && !assembler_busy;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic reset_seen;

  zq_reset_seen u_reset_seen (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seen_o(reset_seen)
  );

  logic fb_valid_any;

  always_comb begin
    fb_valid_any = 1'b0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      fb_valid_any |= fb_o[lane].valid;
    end
  end

  // No port of the core takes or offers a transfer until the synchronized reset has been released.
  // The tops check their own input ports.
  logic port_active;

  assign port_active = s_axil_rsp_o.aw_ready || s_axil_rsp_o.w_ready || s_axil_rsp_o.ar_ready ||
      s_axil_rsp_o.b_valid || s_axil_rsp_o.r_valid || m_axis_det_req_o.tvalid || fb_valid_any;

  a_quiet_in_reset :
  assert property (@(posedge clk_i) reset_seen && !rst_ni |-> !port_active)
  else $error("zq_core: port active in reset");

  a_frame_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_det_req_o.tvalid && !m_axis_det_rsp_i.tready |=>
      m_axis_det_req_o.tvalid && $stable(
      {m_axis_det_req_o.tdata, m_axis_det_req_o.tlast}
  ))
  else $error("zq_core: frame beat withdrawn or changed before tready");

  a_restart_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart |-> drained_q)
  else $error("zq_core: round state restarted while not drained");

  // The tagger's rules on the records that reach the round buffer, which its proof assumes:
  // a kept record of the current generation has its slot's owner, or belongs to a round the
  // tagger still holds, at the free slot that round will take.
  if (Cfg.build == ZqBuildAdc) begin : g_record_rules
    a_record_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_assembler.u_round_buffer.g_adc_checks.record_ahead_wrong)
    else $error("zq_core: record of a held round in a slot that is taken or not its own");

    a_record_behind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_assembler.u_round_buffer.g_adc_checks.record_behind)
    else $error("zq_core: record kept without an owner behind the newest handover");
  end

  // A swap completes within the specification's bound once its round condition holds.
  localparam int unsigned SwapDrainBound = (Cfg.build == ZqBuildAdc) ? 1240 : 1;
  localparam int unsigned SwapDrainW = $clog2(SwapDrainBound + 2);
  logic [SwapDrainW-1:0] swap_drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_drain_q <= '0;
    end else if (!swap_reached) begin
      swap_drain_q <= '0;
    end else if (swap_drain_q <= SwapDrainW'(SwapDrainBound)) begin
      swap_drain_q <= swap_drain_q + SwapDrainW'(1);
    end
  end

  a_swap_drain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      swap_reached |-> swap_drain_q <= SwapDrainW'(SwapDrainBound))
  else $error("zq_core: swap pending %0d cycles past its round condition", SwapDrainBound);

  a_restart_banks_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart |-> !bank_select_valid && bank_busy == '0)
  else $error("zq_core: restart with a parameter bank in use");

  a_fw_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      swap_pending |-> !fw_req && !kernel_fw_req_o.req)
  else $error("zq_core: firmware parameter access while a swap is pending");

  a_fw_not_at_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      swap_done |-> !fw_req && !kernel_fw_req_o.req)
  else $error("zq_core: firmware parameter access in the cycle a swap completes");

  // Every counter has one source: no counter is ever incremented by two units.
  localparam int unsigned Sources = 5;

  logic [ZqCounters-1:0][Sources-1:0] source_now;
  logic [ZqCounters-1:0][Sources-1:0] source_seen_q;
  logic counter_shared;

  always_comb begin
    counter_shared = 1'b0;
    for (int unsigned counter = 0; counter < ZqCounters; counter++) begin
      source_now[counter] = {
        tagger_inc[counter] != '0,
        epoch_inc[counter] != '0,
        assembler_inc[counter] != '0,
        lane_inc[counter] != '0,
        stats_inc[counter] != '0
      };
      if ($countones(source_now[counter] | source_seen_q[counter]) > 1) begin
        counter_shared = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_seen_q <= '0;
    end else begin
      source_seen_q <= source_seen_q | source_now;
    end
  end

  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !counter_shared)
  else $error("zq_core: two units increment one counter");
`endif

endmodule
