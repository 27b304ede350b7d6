// The IQ build with 32 channels, for layout.
module zq_iq_top_reduced
  import zq_pkg::*;
#(
    parameter int unsigned Channels = 32
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  zq_axil_req_t s_axil_req_i,
    output zq_axil_rsp_t s_axil_rsp_o,
    input  zq_axis_req_t s_axis_iq_req_i,
    output zq_axis_rsp_t s_axis_iq_rsp_o,
    output zq_axis_req_t m_axis_det_req_o,
    input  zq_axis_rsp_t m_axis_det_rsp_i,
    output zq_feedback_t fb_o
);

  // Only the channel count differs from the shipped configuration, which
  // shrinks the channel map, the tagger's lookup and the parameter bank. The
  // other fields are copied, so that fields added later follow the build.
  function automatic zq_cfg_t reduced_cfg();
    zq_cfg_t cfg = ZqCfgIq;
    cfg.channels = Channels;
    return cfg;
  endfunction

  localparam zq_cfg_t Cfg = reduced_cfg();

  zq_iq_top #(
      .Cfg(Cfg)
  ) u_top (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_req_i    (s_axil_req_i),
      .s_axil_rsp_o    (s_axil_rsp_o),
      .s_axis_iq_req_i (s_axis_iq_req_i),
      .s_axis_iq_rsp_o (s_axis_iq_rsp_o),
      .m_axis_det_req_o(m_axis_det_req_o),
      .m_axis_det_rsp_i(m_axis_det_rsp_i),
      .fb_o            (fb_o)
  );

endmodule
