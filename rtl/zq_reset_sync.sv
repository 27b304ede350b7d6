// Reset synchronizer with asynchronous assertion and synchronized release.
module zq_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  zq_sync_cell #(
      .ResetValue(1'b0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (1'b1),
      .q_o   (rst_no)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic reset_seen;

  zq_reset_seen u_reset_seen (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seen_o(reset_seen)
  );

  a_assert_at_once :
  assert property (@(posedge clk_i) reset_seen && !rst_ni |-> !rst_no)
  else $error("zq_reset_sync: output released while the input reset is low");

  // Input reset at the last two edges
  logic [1:0] input_history_q;

  always @(posedge clk_i) begin
    input_history_q <= {input_history_q[0], rst_ni};
  end

  a_release_two_edges :
  assert property (@(posedge clk_i) reset_seen && $rose(rst_no) |-> &input_history_q)
  else $error("zq_reset_sync: output released less than two edges after the input");
`endif

endmodule
