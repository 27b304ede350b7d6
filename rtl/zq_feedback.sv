// Feedback port register.
module zq_feedback
  import zq_pkg::*;
#(
    // Unused: the unit is the same in both builds.
    /* verilator lint_off UNUSEDPARAM */
    parameter zq_cfg_t Cfg = ZqCfgIq
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         res_valid_i,
    input  zq_result_t   res_i,
    output zq_feedback_t fb_o
);

  logic valid_q;
  zq_feedback_t fb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= res_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_valid_i) begin
      fb_q.valid <= 1'b1;
      fb_q.channel <= res_i.rec.channel;
      fb_q.qubit <= res_i.rec.qubit;
      fb_q.round <= res_i.rec.round;
      fb_q.shot <= res_i.rec.shot;
      fb_q.timestamp <= res_i.rec.timestamp;
      fb_q.status <= res_i.rec.status;
      fb_q.llr <= res_i.llr;
      fb_q.hard <= res_i.hard;
      fb_q.leak <= res_i.leak;
      fb_q.erasure <= res_i.erasure;
      fb_q.bank <= res_i.rec.bank;
    end
  end

  always_comb begin
    fb_o = fb_q;
    fb_o.valid = valid_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic fields_known;
  logic llr_known;

  // The LLR of a channel whose parameters were never written is unknown, so it is checked apart.
  assign fields_known = !$isunknown(
      {
        fb_o.channel,
        fb_o.qubit,
        fb_o.round,
        fb_o.shot,
        fb_o.timestamp,
        fb_o.status,
        fb_o.erasure,
        fb_o.bank
      }
  );
  assign llr_known = !$isunknown(fb_o.llr);

  logic reset_seen;

  zq_reset_seen u_reset_seen (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seen_o(reset_seen)
  );

  a_quiet_in_reset :
  assert property (@(posedge clk_i) reset_seen && !rst_ni |-> !fb_o.valid)
  else $error("zq_feedback: valid in reset");

  a_record_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fb_o.valid |-> fields_known)
  else $error("zq_feedback: record with unknown fields");

  a_llr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fb_o.valid && llr_known |-> fb_o.llr >= ZqLlrMin)
  else $error("zq_feedback: LLR of -128");

  a_hard_sign :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fb_o.valid && llr_known |-> fb_o.hard == fb_o.llr[ZqLlrW-1])
  else $error("zq_feedback: hard decision disagrees with the LLR sign");

  a_erasure_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fb_o.valid && fb_o.erasure |-> fb_o.llr == '0 && !fb_o.hard && !fb_o.leak)
  else $error("zq_feedback: erased record with an LLR, hard decision or leak flag");
`endif

endmodule
