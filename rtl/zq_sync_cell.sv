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
  // A reset held low from time zero has no falling edge, so the checks in reset start after the
  // first clock edge in reset.
  logic reset_seen_q;

  initial reset_seen_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
  end

  a_reset_value :
  assert property (@(posedge clk_i) reset_seen_q && !rst_ni |-> q_o == ResetValue)
  else $error("zq_sync_cell: output not at its reset value in reset");
`endif

endmodule
