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

endmodule
