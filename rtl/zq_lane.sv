// Classifier lane: one record per clock in, one result per clock out, fixed latency.
module zq_lane
  import zq_pkg::*;
#(
    // Unused: the unit is the same in both builds.
    /* verilator lint_off UNUSEDPARAM */
    parameter zq_cfg_t Cfg = ZqCfgIq
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           rec_valid_i,
    input  zq_record_t                     rec_i,
    output logic                           param_rd_valid_o,
    output logic                           param_rd_bank_o,
    output logic          [ZqChannelW-1:0] param_rd_channel_o,
    input  zq_param_set_t                  param_i,
    output logic                           res_valid_o,
    output zq_result_t                     res_o,
    output logic          [           1:0] bank_busy_o,
    output logic                           busy_o
);

  localparam int unsigned LlW = 32;
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned LikelihoodLatency = 9;
  localparam int unsigned LlrLatency = 8;
  localparam int unsigned Latency = ReadLatency + LikelihoodLatency + LlrLatency;
  localparam int unsigned LlrStart = ReadLatency + LikelihoodLatency;

  if (Latency != ZqLaneLatency) begin : g_bad_latency
    $error("zq_lane: stages add up to %0d cycles, the package says %0d", Latency, ZqLaneLatency);
  end

  function automatic logic classified(zq_status_e status);
    return (status != ZqStUnmapped) && (status != ZqStOverrun);
  endfunction

  // PARAMETER READ
  logic rec_classified;

  assign rec_classified = classified(rec_i.status) && !rec_i.swap_late;
  assign param_rd_valid_o = rec_valid_i && rec_classified;
  assign param_rd_bank_o = rec_i.bank;
  assign param_rd_channel_o = rec_i.channel;

  // Only the record at the input still has to read its bank.
  assign bank_busy_o[0] = param_rd_valid_o && !rec_i.bank;
  assign bank_busy_o[1] = param_rd_valid_o && rec_i.bank;

  // RECORD DELAY LINE
  logic [Latency:1] valid_q, classified_q;
  zq_record_t rec_q[1:Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      classified_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], rec_valid_i};
      classified_q <= {classified_q[Latency-1:1], param_rd_valid_o};
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_valid_i) begin
      rec_q[1] <= rec_i;
    end
  end

  for (genvar n = 2; n <= Latency; n++) begin : g_delay
    always_ff @(posedge clk_i) begin
      if (valid_q[n-1]) begin
        rec_q[n] <= rec_q[n-1];
      end
    end
  end

  assign busy_o = rec_valid_i || (valid_q != '0);

  // LIKELIHOODS
  logic signed [LlW-1:0] l[ZqStates];
  zq_state_param_t state_param[ZqStates];

  assign state_param[0] = param_i.s0;
  assign state_param[1] = param_i.s1;
  assign state_param[2] = param_i.s2;

  for (genvar s = 0; s < ZqStates; s++) begin : g_state
    zq_likelihood u_likelihood (
        .clk_i  (clk_i),
        .i_i    (rec_q[ReadLatency].i),
        .q_i    (rec_q[ReadLatency].q),
        .param_i(state_param[s]),
        .l_o    (l[s])
    );
  end

  // CHANNEL FIELDS TO THE LLR STAGE
  zq_chan_param_t chan_q[ReadLatency+1:LlrStart];

  always_ff @(posedge clk_i) begin
    if (classified_q[ReadLatency]) begin
      chan_q[ReadLatency+1] <= param_i.chan;
    end
  end

  for (genvar n = ReadLatency + 2; n <= LlrStart; n++) begin : g_chan
    always_ff @(posedge clk_i) begin
      if (classified_q[n-1]) begin
        chan_q[n] <= chan_q[n-1];
      end
    end
  end

  // LLR
  zq_llr_t llr;
  logic hard, leak;

  zq_llr u_llr (
      .clk_i (clk_i),
      .l_i   (l),
      .chan_i(chan_q[LlrStart]),
      .llr_o (llr),
      .hard_o(hard),
      .leak_o(leak)
  );

  // RESULT
  logic done_classified;

  assign done_classified = classified_q[Latency];
  assign res_valid_o = valid_q[Latency];

  always_comb begin
    res_o.rec = rec_q[Latency];
    res_o.llr = done_classified ? llr : '0;
    res_o.hard = done_classified && hard;
    res_o.leak = done_classified && leak;
    res_o.erasure = !done_classified;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_i |-> ##(Latency) res_valid_o)
  else $error("record did not leave after %0d cycles", Latency);

  classified_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (classified_q & ~valid_q) == '0)
  else $error("classified flag without a record");

  rec_valid_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(rec_valid_i))
  else $error("unknown record valid");

  rec_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_i |-> !$isunknown(
      {rec_i.status, rec_i.bank, rec_i.swap_late, rec_i.channel}
  ))
  else $error("unknown record control fields");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
