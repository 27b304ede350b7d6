// Reset of the IQ build's netlist from unknown register values.
module tb_gate_iq_reset;
  import zq_pkg::*;

  localparam int unsigned ResetCycles = 32;
  localparam int unsigned SettleCycles = 16;
  localparam int unsigned CheckCycles = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  zq_axil_req_t axil_req;
  zq_axil_rsp_t axil_rsp;
  zq_axis_req_t iq_req;
  zq_axis_rsp_t iq_rsp;
  zq_axis_req_t det_req;
  zq_axis_rsp_t det_rsp;
  zq_feedback_t feedback;
  int unsigned unknown = 0;

  always #1 clk = !clk;

  // IDLE INPUTS
  assign axil_req = '0;
  assign iq_req   = '0;
  assign det_rsp  = '{tready: 1'b1};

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

  // CONTROL OUTPUTS
  function automatic logic [7:0] control();
    return {
      axil_rsp.aw_ready,
      axil_rsp.w_ready,
      axil_rsp.b_valid,
      axil_rsp.ar_ready,
      axil_rsp.r_valid,
      iq_rsp.tready,
      det_req.tvalid,
      feedback.valid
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
