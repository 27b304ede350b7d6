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
    input  zq_adc_word_t                 word_i,        // a cycle before the oscillator output
    output zq_mix_lanes_t                mix_o
);

  localparam int unsigned ProductLatency = 2;
  localparam int unsigned Lanes = ZqWordLanes;
  localparam int unsigned SampleLowW = 7;  // sample bits below the split
  localparam int unsigned SampleHighW = ZqAdcW - SampleLowW;
  localparam int unsigned LoLowW = 8;  // oscillator bits below the split
  localparam int unsigned LoHighW = ZqLoW - LoLowW;
  localparam int unsigned HighHighW = SampleHighW + LoHighW;
  localparam int unsigned HighLowW = SampleHighW + LoLowW + 1;
  localparam int unsigned LowHighW = SampleLowW + 1 + LoHighW;
  localparam int unsigned LowLowW = SampleLowW + LoLowW + 1;
  localparam int unsigned LowKeptW = LowLowW - SampleLowW;
  localparam int unsigned SumW = ZqAdcW + ZqLoW - SampleLowW + 1;
  localparam int unsigned SumLowW = SumW / 2;
  localparam int unsigned MixShift = 13;
  localparam int unsigned SumShift = MixShift - SampleLowW;

  localparam logic [LowLowW-1:0] LowRound = 1 << (MixShift - 1);

  if (SumW - SumShift < ZqMixW || MixShift - 1 < SampleLowW) begin : g_bad_mix_width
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
  // Each mixer product is split into four, at bit 7 of the sample and bit 8 of the oscillator, so
  // that every part has a short carry chain in the first stage. The other parts and the rounding
  // constant are multiples of 2^7, so the lowest 7 bits of the low-by-low part cannot carry into the
  // result and are dropped after the first stage, with the rounding constant added there. The
  // second stage adds the four parts as two rows and a split add.
  localparam int unsigned SubProducts = 4;  // high-high, high-low, low-high, low-low
  localparam int unsigned RowW = SampleHighW + 1;  // a sample part with its sign
  localparam int unsigned MultiplicandW = LoHighW + 1;  // an oscillator part with its sign

  // Each part is a row product with one row for each bit of the sample part. Unsigned parts enter
  // with a zero sign bit, so their top row is empty.
  if (RowW > ZqRowsMaxW || RowW + MultiplicandW > ZqRowProductW) begin : g_bad_part_width
    $error("zq_mix_tone: a mixer part does not fit the row product");
  end

  zq_mix_lanes_t mix_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    // Each part of each product reads its own copy of its sample part, which keeps the load on
    // every register low. Parts 0 and 1 take the high sample bits, parts 2 and 3 the low ones.
    (* keep *) logic [SampleLowW-1:0] sample_q[2][SubProducts];

    always_ff @(posedge clk_i) begin
      for (int part = 0; part < 2; part++) begin
        for (int k = 0; k < SubProducts; k++) begin
          sample_q[part][k] <= (k < 2) ? word_i[l][ZqAdcW-1:SampleLowW] : word_i[l][SampleLowW-1:0];
        end
      end
    end

    for (genvar part = 0; part < 2; part++) begin : g_part
      logic signed [RowW-1:0] sample_high[2];
      logic signed [RowW-1:0] sample_low[2];  // unsigned, with a zero sign bit
      logic signed [ZqLoW-1:0] lo;
      logic signed [MultiplicandW-1:0] lo_high;
      logic signed [MultiplicandW-1:0] lo_low;  // unsigned, with a zero sign bit
      logic signed [LowLowW-1:0] low_low;
      logic signed [HighHighW-1:0] high_high_q;
      logic signed [HighLowW-1:0] high_low_q;
      logic signed [LowHighW-1:0] low_high_q;
      logic [LowKeptW-1:0] low_low_q;
      logic [SumW-1:0] high_high_term, high_low_term, low_high_term, low_low_term;
      logic [SumW-1:0] sum1, carry1, sum2, carry2;
      logic signed [SumW-1:0] sum;

      for (genvar k = 0; k < 2; k++) begin : g_copy
        assign sample_high[k] = RowW'($signed(sample_q[part][k]));
        assign sample_low[k]  = $signed({1'b0, sample_q[part][2+k]});
      end

      assign lo = (part == 0) ? cos[l] : neg_sin[l];
      assign lo_high = MultiplicandW'($signed(lo[ZqLoW-1:LoLowW]));
      assign lo_low = $signed({1'b0, lo[LoLowW-1:0]});
      assign low_low = LowLowW'(row_product(sample_low[1], RowW, 1'b1, lo_low));

      always_ff @(posedge clk_i) begin
        high_high_q <= HighHighW'(row_product(sample_high[0], RowW, 1'b1, lo_high));
        high_low_q  <= HighLowW'(row_product(sample_high[1], RowW, 1'b1, lo_low));
        low_high_q  <= LowHighW'(row_product(sample_low[0], RowW, 1'b1, lo_high));
        low_low_q   <= LowKeptW'((low_low + LowRound) >> SampleLowW);
      end

      // in units of 2^7
      assign high_high_term = SumW'(high_high_q) << LoLowW;
      assign high_low_term = SumW'(high_low_q);
      assign low_high_term = SumW'(low_high_q) << 1;
      assign low_low_term = SumW'(low_low_q);

      assign sum1 = high_high_term ^ high_low_term ^ low_high_term;
      assign carry1 = ((high_high_term & high_low_term) | (high_high_term & low_high_term) |
          (high_low_term & low_high_term)) << 1;
      assign sum2 = sum1 ^ carry1 ^ low_low_term;
      assign carry2 = ((sum1 & carry1) | (sum1 & low_low_term) | (carry1 & low_low_term)) << 1;

      zq_split_add #(
          .Width(SumW),
          .LowW (SumLowW)
      ) u_add (
          .a_i    (sum2),
          .b_i    (carry2),
          .carry_i(1'b0),
          .sum_o  (sum)
      );

      always_ff @(posedge clk_i) begin
        if (part == 0) begin
          mix_q[l].i <= ZqMixW'(sum >>> SumShift);
        end else begin
          mix_q[l].q <= ZqMixW'(sum >>> SumShift);
        end
      end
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

    assign i_product = $signed({g_lane[l].sample_q[0][0], g_lane[l].sample_q[0][2]}) * cos[l];
    assign q_product = $signed({g_lane[l].sample_q[1][0], g_lane[l].sample_q[1][2]}) * neg_sin[l];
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
