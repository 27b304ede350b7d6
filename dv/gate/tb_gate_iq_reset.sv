// Reset of the IQ build's netlist from unknown register values.
module tb_gate_iq_reset;
  import zq_pkg::*;

  logic clk;
  logic rst_n;
  zq_axil_req_t axil_req;
  zq_axil_rsp_t axil_rsp;
  zq_axis_req_t iq_req;
  zq_axis_rsp_t iq_rsp;
  zq_axis_req_t det_req;
  zq_axis_rsp_t det_rsp;
  zq_feedback_t feedback;

  assign iq_req = '0;

  zq_iq_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_req_i    (axil_req),
      .s_axil_rsp_o    (axil_rsp),
      .s_axis_iq_req_i (iq_req),
      .s_axis_iq_rsp_o (iq_rsp),
      .m_axis_det_req_o(det_req),
      .m_axis_det_rsp_i(det_rsp),
      .fb_o            (feedback)
  );

  tb_gate_reset #(
      .BuildControls(2)
  ) u_reset (
      .clk_o           (clk),
      .rst_no          (rst_n),
      .axil_req_o      (axil_req),
      .det_rsp_o       (det_rsp),
      .axil_rsp_i      (axil_rsp),
      .det_req_i       (det_req),
      .build_controls_i({iq_rsp.tready, feedback.valid})
  );

endmodule
