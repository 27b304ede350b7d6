// Three-stage boxplus of two s8 LLRs with erasure.
module zq_boxplus (
    input  logic            clk_i,
    input  zq_pkg::zq_llr_t a_i,
    input  logic            a_erased_i,
    input  zq_pkg::zq_llr_t b_i,
    input  logic            b_erased_i,
    output zq_pkg::zq_llr_t value_o,
    output logic            erased_o
);

  import zq_pkg::*;

  localparam int unsigned WideW = ZqLlrW + 2;
  localparam int unsigned MagW = ZqLlrW + 1;
  localparam int unsigned IndexW = 8;
  localparam int unsigned TableW = 3;

  // STAGE 1: MAGNITUDES, SUM AND DIFFERENCE
  logic signed [WideW-1:0] a_wide;
  logic signed [WideW-1:0] b_wide;
  logic signed [WideW-1:0] sum;
  logic signed [WideW-1:0] difference;
  logic [WideW-1:0] sum_magnitude;
  logic [WideW-1:0] difference_magnitude;
  logic [MagW-1:0] a_magnitude;
  logic [MagW-1:0] b_magnitude;

  logic [MagW-1:0] min_q;
  logic negative_q;
  logic [IndexW-1:0] sum_index_q;
  logic [IndexW-1:0] difference_index_q;
  logic erased_1_q;

  assign a_wide = WideW'(a_i);
  assign b_wide = WideW'(b_i);
  assign sum = a_wide + b_wide;
  assign difference = a_wide - b_wide;
  assign sum_magnitude = sum[WideW-1] ? WideW'(-sum) : WideW'(sum);
  assign difference_magnitude = difference[WideW-1] ? WideW'(-difference) : WideW'(difference);
  assign a_magnitude = a_i[ZqLlrW-1] ? MagW'(-a_wide) : MagW'(a_wide);
  assign b_magnitude = b_i[ZqLlrW-1] ? MagW'(-b_wide) : MagW'(b_wide);

  always_ff @(posedge clk_i) begin
    min_q <= (a_magnitude < b_magnitude) ? a_magnitude : b_magnitude;
    negative_q <= a_i[ZqLlrW-1] ^ b_i[ZqLlrW-1];
    sum_index_q <= (sum_magnitude > WideW'(2 ** IndexW - 1)) ? '1 : sum_magnitude[IndexW-1:0];
    difference_index_q <= (difference_magnitude > WideW'(2 ** IndexW - 1)) ?
        '1 : difference_magnitude[IndexW-1:0];
    erased_1_q <= a_erased_i | b_erased_i;
  end

  // STAGE 2: TABLE LOOKUPS AND SIGNED MINIMUM
  logic [TableW-1:0] sum_correction;
  logic [TableW-1:0] difference_correction;

  logic signed [WideW-1:0] signed_min_q;
  logic [TableW-1:0] sum_correction_q;
  logic [TableW-1:0] difference_correction_q;
  logic erased_2_q;

  zq_boxplus_table u_sum_table (
      .index_i(sum_index_q),
      .value_o(sum_correction)
  );

  zq_boxplus_table u_difference_table (
      .index_i(difference_index_q),
      .value_o(difference_correction)
  );

  always_ff @(posedge clk_i) begin
    signed_min_q <= negative_q ? -$signed(WideW'(min_q)) : $signed(WideW'(min_q));
    sum_correction_q <= sum_correction;
    difference_correction_q <= difference_correction;
    erased_2_q <= erased_1_q;
  end

  // STAGE 3: SUM, SATURATION AND ERASURE
  logic signed [WideW-1:0] total;
  zq_llr_t saturated;

  zq_llr_t value_q;
  logic erased_q;

  assign total = signed_min_q + $signed(
      WideW'(sum_correction_q)
  ) - $signed(
      WideW'(difference_correction_q)
  );

  always_comb begin
    if (total > WideW'(ZqLlrMax)) begin
      saturated = ZqLlrMax;
    end else if (total < WideW'(ZqLlrMin)) begin
      saturated = ZqLlrMin;
    end else begin
      saturated = ZqLlrW'(total);
    end
  end

  always_ff @(posedge clk_i) begin
    value_q  <= erased_2_q ? '0 : saturated;
    erased_q <= erased_2_q;
  end

  assign value_o  = value_q;
  assign erased_o = erased_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The pipeline has no reset, so each check starts one clock in, once the output registers
  // hold a computed result. An unknown result is left to the reader.
  logic value_low;
  logic erased_nonzero;

  assign value_low = value_q < ZqLlrMin;
  assign erased_nonzero = erased_q && value_q != '0;

  a_value_range :
  assert property (@(posedge clk_i) ##1 value_low !== 1'b1)
  else $error("zq_boxplus: value %0d below %0d", $sampled(value_q), ZqLlrMin);

  a_erased_zero :
  assert property (@(posedge clk_i) ##1 erased_nonzero !== 1'b1)
  else $error("zq_boxplus: erased result with value %0d", $sampled(value_q));
`endif

endmodule
