// Reset synchronizer whose output asserts and releases at clock edges, for flops without a clear pin.
module zq_reset_edge (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i) begin
    meta_q <= rst_ni;
    sync_q <= meta_q;
  end

  assign rst_no = sync_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic reset_seen;

  zq_reset_seen u_reset_seen (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seen_o(reset_seen)
  );

  // Input reset at the last two edges
  logic [1:0] input_history_q;

  always @(posedge clk_i) begin
    input_history_q <= {input_history_q[0], rst_ni};
  end

  // A random start state fills the history and the synchronizer with unrelated values, so the
  // check waits until both have taken two edges since the reset was seen.
  logic [1:0] seen_history_q;

  initial seen_history_q = 2'b00;

  always @(posedge clk_i) begin
    seen_history_q <= {seen_history_q[0], reset_seen};
  end

  a_two_edges_late :
  assert property (@(posedge clk_i) seen_history_q[1] && !$isunknown(
      input_history_q
  ) |-> rst_no == input_history_q[1])
  else $error("zq_reset_edge: output is not the input reset of two edges before");
`endif

endmodule
