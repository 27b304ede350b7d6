// Reset of a synthesized netlist from unknown register values, and the check of its control outputs.
module tb_gate_reset
  import zq_pkg::*;
#(
    parameter int unsigned BuildControls = 1  // control outputs of the build's own ports
) (
    output logic clk_o,
    output logic rst_no,
    output zq_axil_req_t axil_req_o,
    output zq_axis_rsp_t det_rsp_o,
    input zq_axil_rsp_t axil_rsp_i,
    input zq_axis_req_t det_req_i,
    input logic [BuildControls-1:0] build_controls_i
);

  localparam int unsigned ResetCycles = 32;
  localparam int unsigned SettleCycles = 16;
  localparam int unsigned CheckCycles = 64;
  localparam int unsigned Controls = 6 + BuildControls;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned unknown = 0;

  always #1 clk = !clk;

  assign clk_o = clk;
  assign rst_no = rst_n;

  // IDLE INPUTS
  assign axil_req_o = '0;
  assign det_rsp_o = '{tready: 1'b1};

  // CONTROL OUTPUTS
  function automatic logic [Controls-1:0] control();
    return {
      axil_rsp_i.aw_ready,
      axil_rsp_i.w_ready,
      axil_rsp_i.b_valid,
      axil_rsp_i.ar_ready,
      axil_rsp_i.r_valid,
      det_req_i.tvalid,
      build_controls_i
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
    if (unknown == 0) $display("PASS: %0d control outputs known in %0d cycles", Controls, CheckCycles);
    $finish;
  end

endmodule
