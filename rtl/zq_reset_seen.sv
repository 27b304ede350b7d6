// Flag for assertions that check outputs during reset.
module zq_reset_seen (
    input  logic clk_i,
    input  logic rst_ni,
    output logic seen_o
);

  // A reset held low from time zero has no falling edge, so checks in reset start after the first
  // clock edge in reset. Simulation only: the initial value is never synthesized.
  logic seen_q;

  initial seen_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      seen_q <= 1'b1;
    end
  end

  assign seen_o = seen_q;

endmodule
