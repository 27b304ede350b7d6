// Top level of the ADC build: four feedline front ends and the trigger path around the core.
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

  // CORE SETTINGS AND EPOCH
  logic enable;
  logic restart;
  logic swap_req;
  zq_map_entry_t [Cfg.channels-1:0] channel_map;
  zq_adc_cfg_t adc_cfg;
  zq_kernel_fw_req_t kernel_fw_req;
  zq_kernel_fw_rsp_t kernel_fw_rsp;
  logic active_bank;
  logic swap_pending;
  logic swap_reached;
  zq_round_t r_swap;
  zq_round_t base;
  logic resync;
  zq_round_t resync_round;
  logic [Feedlines-1:0] enter_valid;
  logic [Feedlines-1:0] enter_bank;
  logic [Feedlines-1:0] enter_overrun;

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
  logic newest_valid;
  zq_round_t newest_round;
  logic bank_select_valid;
  logic bank_select;
  logic [Banks-1:0] inflight;
  logic [Banks-1:0] bank_busy;
  logic trig_select_busy;
  logic expander_busy;
  logic front_busy;

  // FRONT ENDS
  logic [Feedlines-1:0] window_valid;
  zq_window_result_t [Feedlines-1:0] window;
  logic [Feedlines-1:0] feedline_busy;
  logic [Feedlines-1:0][Banks-1:0] feedline_bank_busy;
  logic [Feedlines-1:0] kernel_done;
  zq_tap_t [Feedlines-1:0] kernel_rdata;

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
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .restart_i      (restart),
      .map_i          (channel_map),
      .entry_valid_i  (entry_valid),
      .entry_i        (entry),
      .entry_ready_o  (entry_ready),
      .enter_overrun_i(enter_overrun),
      .room_o         (room),
      .point_valid_o  (point_valid),
      .point_o        (point),
      .info_o         (point_info),
      .desc_valid_o   (desc_valid),
      .desc_o         (desc),
      .busy_o         (expander_busy)
  );

  // BANK USE AND DRAIN
  // A bank is in use from trigger acceptance until the last record of the trigger has read its
  // parameters, and while a window of the bank runs in a front end.
  always_comb begin
    bank_busy = inflight;
    for (int unsigned f = 0; f < Feedlines; f++) begin
      bank_busy |= feedline_bank_busy[f];
    end
  end

  assign front_busy = (feedline_busy != '0) || trig_select_busy || expander_busy;

  // CORE
  zq_core #(
      .Cfg(Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t),
      .feedback_t(feedback_t)
  ) u_core (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_sync_n),
      .s_axil_req_i            (s_axil_req_i),
      .s_axil_rsp_o            (s_axil_rsp_o),
      .point_valid_i           (point_valid),
      .point_i                 (point),
      .point_info_i            (point_info),
      .front_busy_i            (front_busy),
      .enable_o                (enable),
      .restart_o               (restart),
      .swap_req_o              (swap_req),
      .map_o                   (channel_map),
      .adc_cfg_o               (adc_cfg),
      .kernel_fw_req_o         (kernel_fw_req),
      .kernel_fw_rsp_i         (kernel_fw_rsp),
      .active_bank_o           (active_bank),
      .swap_pending_o          (swap_pending),
      .swap_reached_o          (swap_reached),
      .r_swap_o                (r_swap),
      .base_o                  (base),
      .resync_o                (resync),
      .resync_round_o          (resync_round),
      .trig_newest_valid_i     (newest_valid),
      .trig_newest_round_i     (newest_round),
      .trig_bank_select_valid_i(bank_select_valid),
      .trig_bank_select_i      (bank_select),
      .trig_bank_busy_i        (bank_busy),
      .desc_valid_i            (desc_valid),
      .desc_i                  (desc),
      .window_valid_i          (window_valid),
      .window_i                (window),
      .enter_valid_o           (enter_valid),
      .enter_bank_o            (enter_bank),
      .enter_overrun_o         (enter_overrun),
      .m_axis_det_req_o        (m_axis_det_req_o),
      .m_axis_det_rsp_i        (m_axis_det_rsp_i),
      .fb_o                    (fb_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic reset_seen;

  zq_reset_seen u_reset_seen (
      .clk_i (clk_i),
      .rst_ni(rst_sync_n),
      .seen_o(reset_seen)
  );

  // No trigger is taken until the synchronized reset has been released.
  a_trigger_quiet_in_reset :
  assert property (@(posedge clk_i) reset_seen && !rst_sync_n |-> trig_ready_o == '0)
  else $error("zq_adc_top: trigger ready in reset");

  a_entry_taken :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) (entry_valid & ~entry_ready) == '0)
  else $error("zq_adc_top: the expander refused a trigger entry");

  // R_swap is taken from the highest round as registered the cycle before, which holds only
  // while no trigger is accepted in the cycle the request takes effect.
  a_no_trigger_at_swap :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) swap_req |-> trig_ready_o == '0)
  else $error("zq_adc_top: trigger ready in the cycle a swap request takes effect");

  a_kernel_one_done :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) $onehot0(kernel_done))
  else $error("zq_adc_top: kernel access answered by two feedlines");
`endif

endmodule
