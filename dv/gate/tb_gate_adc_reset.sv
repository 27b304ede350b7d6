// Reset of the ADC build's netlist from unknown register values.
module tb_gate_adc_reset;
  import zq_pkg::*;

  localparam int unsigned ResetCycles = 32;
  localparam int unsigned SettleCycles = 16;
  localparam int unsigned CheckCycles = 64;
  localparam int unsigned Controls = 6 + 2 * ZqFeedlines;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  zq_axil_req_t axil_req;
  zq_axil_rsp_t axil_rsp;
  zq_adc_word_t [ZqFeedlines-1:0] adc;
  logic [ZqFeedlines-1:0] trig_valid;
  zq_trigger_t [ZqFeedlines-1:0] trig;
  logic [ZqFeedlines-1:0] trig_ready;
  zq_axis_req_t det_req;
  zq_axis_rsp_t det_rsp;
  zq_feedback_t [ZqFeedlines-1:0] feedback;
  int unsigned unknown = 0;

  always #1 clk = !clk;

  // IDLE INPUTS
  assign axil_req = '0;
  assign adc = '0;
  assign trig_valid = '0;
  assign trig = '0;
  assign det_rsp = '{tready: 1'b1};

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

  // CONTROL OUTPUTS
  function automatic logic [Controls-1:0] control();
    logic [ZqFeedlines-1:0] feedback_valid;
    for (int f = 0; f < ZqFeedlines; f++) feedback_valid[f] = feedback[f].valid;
    return {
      axil_rsp.aw_ready,
      axil_rsp.w_ready,
      axil_rsp.b_valid,
      axil_rsp.ar_ready,
      axil_rsp.r_valid,
      trig_ready,
      det_req.tvalid,
      feedback_valid
    };
  endfunction

  initial begin
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (SettleCycles) @(posedge clk);
    repeat (CheckCycles) begin
      @(negedge clk);
      if ($isunknown(control())) begin
        unknown++;
        $error("unknown control output after reset: %b", control());
      end
    end
    if (unknown == 0) $display("PASS: control outputs known in %0d cycles", CheckCycles);
    $finish;
  end

endmodule
