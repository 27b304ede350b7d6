// Two-flop synchronizer cell.
module zq_sync_cell #(
    parameter logic ResetValue = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_q <= ResetValue;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic reset_seen;

  zq_reset_seen u_reset_seen (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seen_o(reset_seen)
  );

  a_reset_value :
  assert property (@(posedge clk_i) reset_seen && !rst_ni |-> q_o == ResetValue)
  else $error("zq_sync_cell: output not at its reset value in reset");
`endif

endmodule
