// NCO and mixer bank of one feedline: every sample moved to 0 Hz for each of the eight tones.
module zq_nco_mixer
  import zq_pkg::*;
#(
    // Unused: the unit exists in the ADC build only.
    /* verilator lint_off UNUSEDPARAM */
    parameter zq_cfg_t Cfg = ZqCfgAdc
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  zq_adc_word_t                              word_i,
    input  zq_word_ctrl_t                             ctrl_i,
    input  logic          [ZqTones-1:0][ZqPhaseW-1:0] freq_i,
    input  logic          [ZqTones-1:0][ZqPhaseW-1:0] phase_i,
    output zq_mix_word_t                              mix_o,
    output zq_word_ctrl_t                             ctrl_o
);

  localparam int unsigned NcoLatency = 3;
  localparam int unsigned ProductLatency = 2;
  localparam int unsigned Latency = NcoLatency + ProductLatency;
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

  if (Latency != ZqMixerLatency) begin : g_bad_latency
    $error(
        "zq_nco_mixer: stages add up to %0d cycles, the package says %0d", Latency, ZqMixerLatency
    );
  end

  if (SumW - SumShift < ZqMixW || LowKeptW > SumW) begin : g_bad_mix_width
    $error("zq_nco_mixer: the mixed sample does not fit the split product");
  end

  // CONTROL DELAY LINE
  zq_word_ctrl_t ctrl_q[1:Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '{default: '0};
    end else begin
      ctrl_q[1] <= ctrl_i;
      for (int s = 2; s <= Latency; s++) begin
        ctrl_q[s] <= ctrl_q[s-1];
      end
    end
  end

  assign ctrl_o = ctrl_q[Latency];

  // SAMPLE DELAY LINE
  zq_adc_word_t word_q[1:NcoLatency];

  always_ff @(posedge clk_i) begin
    word_q[1] <= word_i;
    for (int s = 2; s <= NcoLatency; s++) begin
      word_q[s] <= word_q[s-1];
    end
  end

  // OSCILLATORS AND MIXERS
  // Each mixer product is split at bit 7 of the sample over two stages. The upper part of the
  // sample and the rounding constant give multiples of 2^7, so the lowest 7 bits of the lower
  // part's product cannot carry into the result and are dropped after the first stage.
  zq_mix_word_t mix_q;

  for (genvar t = 0; t < ZqTones; t++) begin : g_tone
    logic signed [ZqLoW-1:0] cos[Lanes], neg_sin[Lanes];

    zq_nco u_nco (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .freq_i      (freq_i[t]),
        .phase_i     (phase_i[t]),
        .start_i     (ctrl_i.start),
        .start_lane_i(ctrl_i.start_lane),
        .cos_o       (cos),
        .neg_sin_o   (neg_sin)
    );

    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      logic signed [LowProductW-1:0] i_low, q_low;
      logic signed [HighProductW-1:0] i_high, q_high;
      logic signed [LowKeptW-1:0] i_low_q, q_low_q;
      logic signed [HighProductW-1:0] i_high_q, q_high_q;
      logic signed [SumW-1:0] i_sum, q_sum;

      assign i_low  = $signed({1'b0, word_q[NcoLatency][l][LowW-1:0]}) * cos[l];
      assign q_low  = $signed({1'b0, word_q[NcoLatency][l][LowW-1:0]}) * neg_sin[l];
      assign i_high = $signed(word_q[NcoLatency][l][ZqAdcW-1:LowW]) * cos[l];
      assign q_high = $signed(word_q[NcoLatency][l][ZqAdcW-1:LowW]) * neg_sin[l];

      always_ff @(posedge clk_i) begin
        i_low_q  <= LowKeptW'(i_low >>> LowW);
        q_low_q  <= LowKeptW'(q_low >>> LowW);
        i_high_q <= i_high;
        q_high_q <= q_high;
      end

      assign i_sum = SumW'(i_low_q) + SumW'(i_high_q) + SumRound;
      assign q_sum = SumW'(q_low_q) + SumW'(q_high_q) + SumRound;

      always_ff @(posedge clk_i) begin
        mix_q[t][l].i <= ZqMixW'(i_sum >>> SumShift);
        mix_q[t][l].q <= ZqMixW'(q_sum >>> SumShift);
      end
    end
  end

  assign mix_o = mix_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  logic [Latency-1:0] settled_q;  // cycles since the reset, one bit each

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[Latency-2:0], 1'b1};
    end
  end

  ctrl_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled_q[Latency-1] |-> ctrl_o == $past(
      ctrl_i, Latency
  ))
  else $error("zq_nco_mixer: control did not leave %0d cycles after its word", Latency);

  ctrl_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(ctrl_i))
  else $error("zq_nco_mixer: unknown word control");

  start_in_window_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_i.start |-> ctrl_i.lane_valid[
      ctrl_i.start_lane
  ])
  else $error("zq_nco_mixer: window start on a lane outside the window");

  // The split products against the whole ones.
  localparam int unsigned WholeW = ZqAdcW + ZqLoW;
  localparam logic signed [WholeW-1:0] WholeRound = 1 <<< (MixShift - 1);

  for (genvar t = 0; t < ZqTones; t++) begin : g_whole
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      logic signed [WholeW-1:0] i_product, q_product;
      logic signed [ZqMixW-1:0] i_whole, q_whole;

      assign i_product = $signed(word_q[NcoLatency][l]) * g_tone[t].cos[l];
      assign q_product = $signed(word_q[NcoLatency][l]) * g_tone[t].neg_sin[l];
      assign i_whole   = ZqMixW'((i_product + WholeRound) >>> MixShift);
      assign q_whole   = ZqMixW'((q_product + WholeRound) >>> MixShift);

      logic [2*ZqMixW-1:0] whole_q[ProductLatency];

      always_ff @(posedge clk_i) begin
        whole_q[0] <= {q_whole, i_whole};
        for (int s = 1; s < ProductLatency; s++) begin
          whole_q[s] <= whole_q[s-1];
        end
      end

      split_product_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
          whole_q[ProductLatency-1]
      ) |-> mix_o[t][l] == whole_q[ProductLatency-1])
      else
        $error("zq_nco_mixer: split product of tone %0d, lane %0d disagrees with the whole", t, l);
    end
  end

  for (genvar t = 0; t < ZqTones; t++) begin : g_known
    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      mix_known_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_o.lane_valid[l] |-> !$isunknown(
          mix_o[t][l]
      ))
      else $error("zq_nco_mixer: unknown mixed sample of tone %0d, lane %0d in a window", t, l);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
