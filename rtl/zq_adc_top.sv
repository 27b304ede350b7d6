// Top level of the ADC build: four feedline front ends, the trigger path and four lanes.
module zq_adc_top
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgAdc,
    parameter type axil_req_t = zq_axil_req_t,
    parameter type axil_rsp_t = zq_axil_rsp_t,
    parameter type axis_req_t = zq_axis_req_t,
    parameter type axis_rsp_t = zq_axis_rsp_t,
    parameter type feedback_t = zq_feedback_t,
    localparam int unsigned Feedlines = ZqFeedlines
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  axil_req_t                    s_axil_req_i,
    output axil_rsp_t                    s_axil_rsp_o,
    input  zq_adc_word_t [Feedlines-1:0] adc_i,
    input  logic         [Feedlines-1:0] trig_valid_i,
    input  zq_trigger_t  [Feedlines-1:0] trig_i,
    output logic         [Feedlines-1:0] trig_ready_o,
    output axis_req_t                    m_axis_det_req_o,
    input  axis_rsp_t                    m_axis_det_rsp_i,
    output feedback_t    [Feedlines-1:0] fb_o
);

  localparam int unsigned MaskW = 2 ** ZqPosW;
  localparam int unsigned Banks = 2;

  if (Cfg.build != ZqBuildAdc || Cfg.channels != Feedlines * ZqTones || Cfg.lanes != Feedlines)
  begin : g_bad_cfg
    $error("zq_adc_top: the configuration is not the ADC build's");
  end

  logic rst_sync_n;

  zq_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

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
  zq_adc_cfg_t adc_cfg;
  zq_kernel_fw_req_t kernel_fw_req;
  zq_kernel_fw_rsp_t kernel_fw_rsp;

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
  logic [Banks-1:0] inflight;
  logic [Banks-1:0] bank_busy;

  // TRIGGER PATH
  logic [Feedlines-1:0] trig_bank;
  logic [Feedlines-1:0] trig_far;
  logic [Feedlines-1:0] trig_swap_late;
  logic [Feedlines-1:0] room;
  logic [Feedlines-1:0] entry_valid;
  zq_trig_entry_t [Feedlines-1:0] entry;
  logic [Feedlines-1:0] entry_ready;
  logic point_valid;
  zq_point_t point;
  zq_entry_info_t point_info;
  logic [Feedlines-1:0] desc_valid;
  zq_window_desc_t [Feedlines-1:0] desc;
  logic trig_select_busy;
  logic expander_busy;

  // FRONT ENDS
  logic [Feedlines-1:0] window_valid;
  zq_window_result_t [Feedlines-1:0] window;
  logic [Feedlines-1:0] feedline_busy;
  logic [Feedlines-1:0][Banks-1:0] feedline_bank_busy;
  logic [Feedlines-1:0] kernel_done;
  zq_tap_t [Feedlines-1:0] kernel_rdata;

  // TAGGER
  logic rec_valid;
  zq_record_t rec;
  logic close_valid;
  zq_close_t close_token;
  logic [MaskW-1:0] close_mask;
  zq_round_t base;
  logic tagger_held;
  logic tagger_busy;
  logic resync;
  zq_round_t resync_round;

  // LANES
  logic fw_req;
  logic fw_we;
  logic [ZqChannelW-1:0] fw_channel;
  logic [1:0] fw_state;
  logic [ZqParamW-1:0] fw_wdata;
  logic [ZqParamW-1:0] fw_rdata;
  logic res_valid;
  zq_result_t res;
  logic [Feedlines-1:0] enter_valid;
  logic [Feedlines-1:0] enter_bank;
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

  // REGISTER FILE
  zq_regfile #(
      .Cfg(Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regfile (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .axil_req_i    (s_axil_req_i),
      .axil_rsp_o    (s_axil_rsp_o),
      .drained_i     (drained_q),
      .swap_pending_i(swap_pending),
      .active_bank_i (active_bank),
      .r_swap_i      (r_swap),
      .base_i        (base),
      .emit_round_i  (emit_round),
      .counter_inc_i (counter_inc),
      .fw_req_o      (fw_req),
      .fw_we_o       (fw_we),
      .fw_channel_o  (fw_channel),
      .fw_state_o    (fw_state),
      .fw_wdata_o    (fw_wdata),
      .fw_rdata_i    (fw_rdata),
      .enable_o      (enable),
      .restart_o     (restart),
      .swap_req_o    (swap_req),
      .round_start_o (round_start),
      .timeout_o     (timeout),
      .depth_o       (depth),
      .map_o         (channel_map),
      .check_count_o (check_count),
      .data_count_o  (data_count),
      .stats_ctrl_o  (stats_ctrl),
      .stats_status_i(stats_status),
      .stats_rd_req_o(stats_rd_req),
      .stats_rd_rsp_i(stats_rd_rsp),
      .adc_cfg_o     (adc_cfg),
      .kernel_fw_o   (kernel_fw_req),
      .kernel_fw_i   (kernel_fw_rsp)
  );

  // TRIGGER SELECTION
  zq_trig_select #(
      .Cfg(Cfg)
  ) u_trig_select (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .trig_valid_i       (trig_valid_i),
      .trig_i             (trig_i),
      .trig_ready_i       (trig_ready_o),
      .active_bank_i      (active_bank),
      .swap_pending_i     (swap_pending),
      .swap_reached_i     (swap_reached),
      .r_swap_i           (r_swap),
      .base_i             (base),
      .map_i              (channel_map),
      .resync_i           (resync),
      .resync_round_i     (resync_round),
      .restart_i          (restart),
      .lane_enter_valid_i (enter_valid),
      .lane_enter_bank_i  (enter_bank),
      .bank_o             (trig_bank),
      .swap_late_o        (trig_swap_late),
      .out_of_range_o     (trig_far),
      .newest_valid_o     (newest_valid),
      .newest_round_o     (newest_round),
      .bank_select_valid_o(bank_select_valid),
      .bank_select_o      (bank_select),
      .inflight_o         (inflight),
      .busy_o             (trig_select_busy)
  );

  // FEEDLINE FRONT ENDS
  // No trigger is accepted in the cycle a swap request takes effect, so R_swap can be taken from
  // the registered highest round.
  for (genvar f = 0; f < Feedlines; f++) begin : g_feedline
    logic [ZqTones-1:0][ZqPhaseW-1:0] freq;
    logic [ZqTones-1:0][ZqPhaseW-1:0] phase;
    logic [Banks-1:0][ZqKernelLenW-1:0] kernel_len;
    logic [Banks-1:0][ZqTones-1:0][ZqOutShiftW-1:0] out_shift;
    logic kernel_req;

    for (genvar t = 0; t < ZqTones; t++) begin : g_tone
      assign freq[t]  = adc_cfg.freq[f*ZqTones+t];
      assign phase[t] = adc_cfg.phase[f*ZqTones+t];
      for (genvar b = 0; b < Banks; b++) begin : g_bank
        assign out_shift[b][t] = adc_cfg.out_shift[b][f*ZqTones+t];
      end
    end

    for (genvar b = 0; b < Banks; b++) begin : g_len
      assign kernel_len[b] = adc_cfg.kernel_len[b][f];
    end

    assign kernel_req = kernel_fw_req.req && (kernel_fw_req.feedline == 2'(f));

    zq_adc_feedline #(
        .Cfg(Cfg)
    ) u_feedline (
        .clk_i              (clk_i),
        .rst_ni             (rst_sync_n),
        .enable_i           (enable && room[f] && !swap_req),
        .adc_i              (adc_i[f]),
        .trig_valid_i       (trig_valid_i[f]),
        .trig_i             (trig_i[f]),
        .trig_bank_i        (trig_bank[f]),
        .trig_out_of_range_i(trig_far[f]),
        .trig_swap_late_i   (trig_swap_late[f]),
        .trig_ready_o       (trig_ready_o[f]),
        .entry_valid_o      (entry_valid[f]),
        .entry_o            (entry[f]),
        .entry_ready_i      (entry_ready[f]),
        .res_valid_o        (window_valid[f]),
        .res_o              (window[f]),
        .decim_i            (adc_cfg.feedline[f].decim),
        .boxcars_i          (adc_cfg.feedline[f].boxcars),
        .align_i            (adc_cfg.feedline[f].align),
        .freq_i             (freq),
        .phase_i            (phase),
        .kernel_len_i       (kernel_len),
        .out_shift_i        (out_shift),
        .fw_req_i           (kernel_req),
        .fw_we_i            (kernel_fw_req.we),
        .fw_bank_i          (!active_bank),
        .fw_tap_i           (kernel_fw_req.tap),
        .fw_tone_i          (kernel_fw_req.tone),
        .fw_wdata_i         (kernel_fw_req.wdata),
        .fw_done_o          (kernel_done[f]),
        .fw_rdata_o         (kernel_rdata[f]),
        .busy_o             (feedline_busy[f]),
        .bank_busy_o        (feedline_bank_busy[f])
    );
  end

  // Kernel accesses go to one feedline at a time, and only its done pulse is raised.
  always_comb begin
    kernel_fw_rsp = '0;
    for (int unsigned f = 0; f < Feedlines; f++) begin
      kernel_fw_rsp.done |= kernel_done[f];
      if (kernel_fw_req.feedline == 2'(f)) begin
        kernel_fw_rsp.rdata = kernel_rdata[f];
      end
    end
  end

  // TRIGGER EXPANDER
  zq_trig_expander #(
      .Cfg(Cfg)
  ) u_expander (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .restart_i    (restart),
      .entry_valid_i(entry_valid),
      .entry_i      (entry),
      .entry_ready_o(entry_ready),
      .room_o       (room),
      .point_valid_o(point_valid),
      .point_o      (point),
      .info_o       (point_info),
      .desc_valid_o (desc_valid),
      .desc_o       (desc),
      .busy_o       (expander_busy)
  );

  // SHOT TAGGER
  // The tagger's own choice of bank and its newest round serve the IQ build only.
  /* verilator lint_off PINCONNECTEMPTY */
  zq_shot_tagger #(
      .Cfg(Cfg)
  ) u_tagger (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .point_valid_i      (point_valid),
      .point_i            (point),
      .info_i             (point_info),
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
      .newest_valid_o     (),
      .newest_round_o     (),
      .held_o             (tagger_held),
      .busy_o             (tagger_busy),
      .bank_select_valid_o(),
      .bank_select_o      (),
      .resync_o           (resync),
      .resync_round_o     (resync_round),
      .counter_inc_o      (tagger_inc)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // EPOCH
  // A bank is in use from trigger acceptance until the last record of the trigger has read its
  // parameters, and while a window of the bank runs in a front end.
  always_comb begin
    bank_busy = inflight;
    for (int unsigned f = 0; f < Feedlines; f++) begin
      bank_busy |= feedline_bank_busy[f];
    end
  end

  zq_epoch #(
      .Cfg(Cfg)
  ) u_epoch (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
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

  // LANES, FEEDBACK AND MERGE
  zq_adc_lanes #(
      .Cfg(Cfg),
      .feedback_t(feedback_t)
  ) u_lanes (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .active_bank_i(active_bank),
      .rec_valid_i  (rec_valid),
      .rec_i        (rec),
      .desc_valid_i (desc_valid),
      .desc_i       (desc),
      .res_valid_i  (window_valid),
      .res_i        (window),
      .fw_req_i     (fw_req),
      .fw_we_i      (fw_we),
      .fw_channel_i (fw_channel),
      .fw_state_i   (fw_state),
      .fw_wdata_i   (fw_wdata),
      .fw_rdata_o   (fw_rdata),
      .fb_o         (fb_o),
      .res_valid_o  (res_valid),
      .res_o        (res),
      .enter_valid_o(enter_valid),
      .enter_bank_o (enter_bank),
      .busy_o       (lanes_busy)
  );

  // DETECTOR ASSEMBLER
  zq_detector_assembler #(
      .Cfg(Cfg)
  ) u_assembler (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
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
      .rst_ni       (rst_sync_n),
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
  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      counter_inc <= '0;
    end else begin
      for (int unsigned counter = 0; counter < ZqCounters; counter++) begin
        counter_inc[counter] <= tagger_inc[counter] + epoch_inc[counter] + assembler_inc[counter]
            + lane_inc[counter] + stats_inc[counter];
      end
    end
  end

  // DRAIN STATUS
  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      drained_q <= 1'b1;
    end else begin
      drained_q <= !enable && (feedline_busy == '0) && !trig_select_busy && !expander_busy &&
          !point_valid && !tagger_busy && !tagger_held && !lanes_busy && !assembler_busy;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic reset_seen;

  zq_reset_seen u_reset_seen (
      .clk_i (clk_i),
      .rst_ni(rst_sync_n),
      .seen_o(reset_seen)
  );

  logic fb_valid_any;

  always_comb begin
    fb_valid_any = 1'b0;
    for (int unsigned f = 0; f < Feedlines; f++) begin
      fb_valid_any |= fb_o[f].valid;
    end
  end

  // No port takes or offers a transfer until the synchronized reset has been released.
  logic port_active;

  assign port_active = (trig_ready_o != '0) || s_axil_rsp_o.aw_ready || s_axil_rsp_o.w_ready ||
      s_axil_rsp_o.ar_ready || s_axil_rsp_o.b_valid || s_axil_rsp_o.r_valid ||
      m_axis_det_req_o.tvalid || fb_valid_any;

  a_quiet_in_reset :
  assert property (@(posedge clk_i) reset_seen && !rst_sync_n |-> !port_active)
  else $error("zq_adc_top: port active in reset");

  a_frame_held :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      m_axis_det_req_o.tvalid && !m_axis_det_rsp_i.tready |=>
      m_axis_det_req_o.tvalid && $stable(
      {m_axis_det_req_o.tdata, m_axis_det_req_o.tlast}
  ))
  else $error("zq_adc_top: frame beat withdrawn or changed before tready");

  a_entry_taken :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) (entry_valid & ~entry_ready) == '0)
  else $error("zq_adc_top: the expander refused a trigger entry");

  a_restart_drained :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) restart |-> drained_q)
  else $error("zq_adc_top: round state restarted while not drained");

  // A swap completes within the specification's bound once its round condition holds.
  localparam int unsigned SwapDrainBound = 1240;
  localparam int unsigned SwapDrainW = $clog2(SwapDrainBound + 2);
  logic [SwapDrainW-1:0] swap_drain_q;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      swap_drain_q <= '0;
    end else if (!swap_reached) begin
      swap_drain_q <= '0;
    end else if (swap_drain_q <= SwapDrainW'(SwapDrainBound)) begin
      swap_drain_q <= swap_drain_q + SwapDrainW'(1);
    end
  end

  a_swap_drain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      swap_reached |-> swap_drain_q <= SwapDrainW'(SwapDrainBound))
  else $error("zq_adc_top: swap pending %0d cycles past its round condition", SwapDrainBound);

  a_fw_not_at_swap :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      swap_done |-> !fw_req && !kernel_fw_req.req)
  else $error("zq_adc_top: firmware parameter access in the cycle a swap completes");

  a_kernel_one_done :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) $onehot0(kernel_done))
  else $error("zq_adc_top: kernel access answered by two feedlines");
`endif

endmodule
