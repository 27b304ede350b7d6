// One tone's oscillator and its mixers: the four samples of a word moved to 0 Hz.
module zq_mix_tone
  import zq_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic          [ZqPhaseW-1:0] freq_i,
    input  logic          [ZqPhaseW-1:0] phase_i,
    input  logic                         start_i,
    input  logic          [         1:0] start_lane_i,
    input  zq_adc_word_t                 word_i,        // the word the oscillator output is for
    output zq_mix_lanes_t                mix_o
);

  localparam int unsigned ProductLatency = 2;
  localparam int unsigned Lanes = ZqWordLanes;
  localparam int unsigned LowW = 7;  // sample bits below the split
  localparam int unsigned HighW = ZqAdcW - LowW;
  localparam int unsigned LowProductW = LowW + 1 + ZqLoW;
  localparam int unsigned LowKeptW = LowProductW - LowW;
  localparam int unsigned HighProductW = HighW + ZqLoW;
  localparam int unsigned SumW = HighProductW + 1;
  localparam int unsigned MixShift = 13;
  localparam int unsigned SumShift = MixShift - LowW;

  localparam logic signed [SumW-1:0] SumRound = 1 <<< (SumShift - 1);

  if (SumW - SumShift < ZqMixW || LowKeptW > SumW) begin : g_bad_mix_width
    $error("zq_mix_tone: the mixed sample does not fit the split product");
  end

  // OSCILLATOR
  logic signed [ZqLoW-1:0] cos[Lanes], neg_sin[Lanes];

  zq_nco u_nco (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .freq_i      (freq_i),
      .phase_i     (phase_i),
      .start_i     (start_i),
      .start_lane_i(start_lane_i),
      .cos_o       (cos),
      .neg_sin_o   (neg_sin)
  );

  // MIXERS
  // Each mixer product is split at bit 7 of the sample over two stages. The upper part of the
  // sample and the rounding constant give multiples of 2^7, so the lowest 7 bits of the lower
  // part's product cannot carry into the result and are dropped after the first stage.
  zq_mix_lanes_t mix_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    logic signed [LowProductW-1:0] i_low, q_low;
    logic signed [HighProductW-1:0] i_high, q_high;
    logic signed [LowKeptW-1:0] i_low_q, q_low_q;
    logic signed [HighProductW-1:0] i_high_q, q_high_q;
    logic signed [SumW-1:0] i_sum, q_sum;

    assign i_low  = $signed({1'b0, word_i[l][LowW-1:0]}) * cos[l];
    assign q_low  = $signed({1'b0, word_i[l][LowW-1:0]}) * neg_sin[l];
    assign i_high = $signed(word_i[l][ZqAdcW-1:LowW]) * cos[l];
    assign q_high = $signed(word_i[l][ZqAdcW-1:LowW]) * neg_sin[l];

    always_ff @(posedge clk_i) begin
      i_low_q  <= LowKeptW'(i_low >>> LowW);
      q_low_q  <= LowKeptW'(q_low >>> LowW);
      i_high_q <= i_high;
      q_high_q <= q_high;
    end

    assign i_sum = SumW'(i_low_q) + SumW'(i_high_q) + SumRound;
    assign q_sum = SumW'(q_low_q) + SumW'(q_high_q) + SumRound;

    always_ff @(posedge clk_i) begin
      mix_q[l].i <= ZqMixW'(i_sum >>> SumShift);
      mix_q[l].q <= ZqMixW'(q_sum >>> SumShift);
    end
  end

  assign mix_o = mix_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The split products against the whole ones. The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned WholeW = ZqAdcW + ZqLoW;
  localparam logic signed [WholeW-1:0] WholeRound = 1 <<< (MixShift - 1);

  for (genvar l = 0; l < Lanes; l++) begin : g_whole
    logic signed [WholeW-1:0] i_product, q_product;
    logic signed [ZqMixW-1:0] i_whole, q_whole;
    logic [2*ZqMixW-1:0] whole_q[ProductLatency];

    assign i_product = $signed(word_i[l]) * cos[l];
    assign q_product = $signed(word_i[l]) * neg_sin[l];
    assign i_whole   = ZqMixW'((i_product + WholeRound) >>> MixShift);
    assign q_whole   = ZqMixW'((q_product + WholeRound) >>> MixShift);

    always_ff @(posedge clk_i) begin
      whole_q[0] <= {q_whole, i_whole};
      for (int s = 1; s < ProductLatency; s++) begin
        whole_q[s] <= whole_q[s-1];
      end
    end

    split_product_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        whole_q[ProductLatency-1]
    ) |-> mix_o[l] == whole_q[ProductLatency-1])
    else $error("zq_mix_tone: split product of lane %0d disagrees with the whole", l);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
