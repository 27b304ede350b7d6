// Reset of the ADC build's netlist from unknown register values.
module tb_gate_adc_reset;
  import zq_pkg::*;

  logic clk;
  logic rst_n;
  zq_axil_req_t axil_req;
  zq_axil_rsp_t axil_rsp;
  zq_adc_word_t [ZqFeedlines-1:0] adc;
  logic [ZqFeedlines-1:0] trig_valid;
  zq_trigger_t [ZqFeedlines-1:0] trig;
  logic [ZqFeedlines-1:0] trig_ready;
  zq_axis_req_t det_req;
  zq_axis_rsp_t det_rsp;
  zq_feedback_t [ZqFeedlines-1:0] feedback;
  logic [ZqFeedlines-1:0] feedback_valid;

  assign adc = '0;
  assign trig_valid = '0;
  assign trig = '0;

  zq_adc_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_req_i    (axil_req),
      .s_axil_rsp_o    (axil_rsp),
      .adc_i           (adc),
      .trig_valid_i    (trig_valid),
      .trig_i          (trig),
      .trig_ready_o    (trig_ready),
      .m_axis_det_req_o(det_req),
      .m_axis_det_rsp_i(det_rsp),
      .fb_o            (feedback)
  );

  for (genvar f = 0; f < ZqFeedlines; f++) begin : g_feedback
    assign feedback_valid[f] = feedback[f].valid;
  end

  tb_gate_reset #(
      .BuildControls(2 * ZqFeedlines)
  ) u_reset (
      .clk_o           (clk),
      .rst_no          (rst_n),
      .axil_req_o      (axil_req),
      .det_rsp_o       (det_rsp),
      .axil_rsp_i      (axil_rsp),
      .det_req_i       (det_req),
      .build_controls_i({trig_ready, feedback_valid})
  );

endmodule
