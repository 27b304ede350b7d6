// Top level of the IQ build.
module zq_iq_top
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgIq,
    parameter type axil_req_t = zq_axil_req_t,
    parameter type axil_rsp_t = zq_axil_rsp_t,
    parameter type axis_req_t = zq_axis_req_t,
    parameter type axis_rsp_t = zq_axis_rsp_t,
    parameter type feedback_t = zq_feedback_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  axil_req_t s_axil_req_i,
    output axil_rsp_t s_axil_rsp_o,
    input  axis_req_t s_axis_iq_req_i,
    output axis_rsp_t s_axis_iq_rsp_o,
    output axis_req_t m_axis_det_req_o,
    input  axis_rsp_t m_axis_det_rsp_i,
    output feedback_t fb_o
);

  logic rst_sync_n;
  logic enable;
  logic point_valid;
  zq_point_t point;

  zq_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  zq_iq_ingress #(
      .Cfg(Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_ingress (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .enable_i     (enable),
      .s_axis_req_i (s_axis_iq_req_i),
      .s_axis_rsp_o (s_axis_iq_rsp_o),
      .point_valid_o(point_valid),
      .point_o      (point)
  );

  // The ADC build's trigger path takes the core's epoch, settings and lane entries.
  /* verilator lint_off PINCONNECTEMPTY */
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
      .point_info_i            ('0),
      .front_busy_i            (1'b0),
      .enable_o                (enable),
      .restart_o               (),
      .swap_req_o              (),
      .map_o                   (),
      .adc_cfg_o               (),
      .kernel_fw_req_o         (),
      .kernel_fw_rsp_i         ('0),
      .active_bank_o           (),
      .swap_pending_o          (),
      .swap_reached_o          (),
      .r_swap_o                (),
      .base_o                  (),
      .resync_o                (),
      .resync_round_o          (),
      .trig_newest_valid_i     (1'b0),
      .trig_newest_round_i     ('0),
      .trig_bank_select_valid_i(1'b0),
      .trig_bank_select_i      (1'b0),
      .trig_bank_busy_i        ('0),
      .desc_valid_i            ('0),
      .desc_i                  ('0),
      .window_valid_i          ('0),
      .window_i                ('0),
      .enter_valid_o           (),
      .enter_bank_o            (),
      .enter_overrun_o         (),
      .m_axis_det_req_o        (m_axis_det_req_o),
      .m_axis_det_rsp_i        (m_axis_det_rsp_i),
      .fb_o                    (fb_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ASSERTIONS
`ifndef SYNTHESIS
  logic point_accept;

  assign point_accept = s_axis_iq_req_i.tvalid && s_axis_iq_rsp_o.tready;

  logic reset_seen;

  zq_reset_seen u_reset_seen (
      .clk_i (clk_i),
      .rst_ni(rst_sync_n),
      .seen_o(reset_seen)
  );

  // The input stream takes no point until the synchronized reset has been released.
  a_ingress_quiet_in_reset :
  assert property (@(posedge clk_i) reset_seen && !rst_sync_n |-> !s_axis_iq_rsp_o.tready)
  else $error("zq_iq_top: input stream ready in reset");

  a_point_held :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      s_axis_iq_req_i.tvalid && !s_axis_iq_rsp_o.tready |=>
      s_axis_iq_req_i.tvalid && $stable(
      s_axis_iq_req_i.tdata
  ))
  else $error("zq_iq_top: input point withdrawn or changed before tready");

  a_record_per_point :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      point_accept |-> ##ZqFbLatency fb_o.valid)
  else $error("zq_iq_top: accepted point without its feedback record");

  a_no_stray_record :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      !point_accept |-> ##ZqFbLatency !fb_o.valid)
  else $error("zq_iq_top: feedback record without an accepted point");
`endif

endmodule
