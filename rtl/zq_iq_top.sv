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

  zq_core #(
      .Cfg(Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t),
      .feedback_t(feedback_t)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .s_axil_req_i    (s_axil_req_i),
      .s_axil_rsp_o    (s_axil_rsp_o),
      .point_valid_i   (point_valid),
      .point_i         (point),
      .enable_o        (enable),
      .m_axis_det_req_o(m_axis_det_req_o),
      .m_axis_det_rsp_i(m_axis_det_rsp_i),
      .fb_o            (fb_o)
  );

endmodule
