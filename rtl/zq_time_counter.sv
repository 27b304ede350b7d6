// Free-running cycle counter in two halves, the upper one fed by a carry registered a cycle early.
module zq_time_counter #(
    parameter  int unsigned Width = 64,
    localparam int unsigned HalfW = Width / 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    output logic [Width-1:0] count_o
);

  if ((Width % 2) != 0 || Width < 4) begin : g_bad_width
    $error("zq_time_counter: Width must be even and at least 4");
  end

  logic [HalfW-1:0] low_q;
  logic [HalfW-1:0] high_q;
  logic carry_q;

  // Counts from all ones, so the first cycle after reset reads 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q   <= '1;
      high_q  <= '1;
      carry_q <= 1'b1;
    end else begin
      low_q   <= low_q + HalfW'(1);
      carry_q <= low_q == {{(HalfW - 1) {1'b1}}, 1'b0};
      if (carry_q) begin
        high_q <= high_q + HalfW'(1);
      end
    end
  end

  assign count_o = {high_q, low_q};

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  a_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> count_o == $past(
      count_o
  ) + Width'(1))
  else $error("zq_time_counter: count skipped");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
