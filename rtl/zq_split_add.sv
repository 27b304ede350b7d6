// Add split at the lower half, with the upper half formed for both carries.
module zq_split_add #(
    parameter  int unsigned Width  = 32,
    parameter  int unsigned LowW   = Width / 2,
    localparam int unsigned UpperW = Width - LowW
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic             carry_i,
    output logic [Width-1:0] sum_o
);

  if ((LowW < 1) || (LowW >= Width)) begin : g_bad_split
    $error("zq_split_add: the lower half must leave an upper half");
  end

  logic [LowW:0] low;
  // Both upper candidates are kept, else synthesis joins them into one ripple chain again.
  (* keep *) logic [UpperW-1:0] upper, upper_carry;

  assign low = {1'b0, a_i[LowW-1:0]} + {1'b0, b_i[LowW-1:0]} + (LowW + 1)'(carry_i);
  assign upper = a_i[Width-1:LowW] + b_i[Width-1:LowW];
  assign upper_carry = a_i[Width-1:LowW] + b_i[Width-1:LowW] + UpperW'(1);
  assign sum_o = {low[LowW] ? upper_carry : upper, low[LowW-1:0]};

endmodule
