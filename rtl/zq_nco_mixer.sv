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
    output zq_word_ctrl_t                             ctrl_early_o,  // a cycle ahead of ctrl_o
    output zq_word_ctrl_t                             ctrl_o
);

  localparam int unsigned NcoLatency = 3;
  localparam int unsigned ProductLatency = 2;
  localparam int unsigned Latency = NcoLatency + ProductLatency;
  localparam int unsigned Lanes = ZqWordLanes;

  if (Latency != ZqMixerLatency) begin : g_bad_latency
    $error(
        "zq_nco_mixer: stages add up to %0d cycles, the package says %0d", Latency, ZqMixerLatency
    );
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

  assign ctrl_early_o = ctrl_q[Latency-1];
  assign ctrl_o = ctrl_q[Latency];

  // SAMPLE DELAY LINE
  // The last stage lies in each tone, which holds its own copies of the word.
  zq_adc_word_t word_q[1:NcoLatency-1];

  always_ff @(posedge clk_i) begin
    word_q[1] <= word_i;
    for (int s = 2; s < NcoLatency; s++) begin
      word_q[s] <= word_q[s-1];
    end
  end

  // TONES
  for (genvar t = 0; t < ZqTones; t++) begin : g_tone
    zq_mix_tone u_tone (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .freq_i      (freq_i[t]),
        .phase_i     (phase_i[t]),
        .start_i     (ctrl_i.start),
        .start_lane_i(ctrl_i.start_lane),
        .word_i      (word_q[NcoLatency-1]),
        .mix_o       (mix_o[t])
    );
  end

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
