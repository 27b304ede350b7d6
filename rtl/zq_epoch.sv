// Parameter bank epoch: the active bank, the pending swap and its first round R_swap.
module zq_epoch
  import zq_pkg::*;
#(
    // Unused: the unit is the same in both builds.
    /* verilator lint_off UNUSEDPARAM */
    parameter zq_cfg_t Cfg = ZqCfgIq
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  swap_req_i,
    input  logic                  restart_i,
    input  logic                  newest_valid_i,
    input  zq_round_t             newest_round_i,
    input  zq_round_t             base_i,
    input  logic                  bank_select_valid_i,
    input  logic                  bank_select_i,
    input  logic            [1:0] bank_busy_i,
    output logic                  active_bank_o,
    output logic                  swap_pending_o,
    output logic                  swap_reached_o,
    output zq_round_t             r_swap_o,
    output logic                  swap_done_o,
    output zq_counter_inc_t       counter_inc_o
);

  logic active_q;
  logic pending_q;
  logic reached_q;  // round condition seen since the request
  zq_round_t r_swap_q;
  logic done_q;

  logic request;
  logic old_in_use;
  logic reached;
  logic complete_pending;
  logic complete_now;
  logic done;

  // A record choosing the old bank this cycle, or still to read it, holds the swap off.
  assign old_in_use = (bank_select_valid_i && (bank_select_i == active_q)) || bank_busy_i[active_q];

  // The condition is kept once seen, because a resynchronisation can move the base more than
  // half the round range past R_swap.
  assign reached = pending_q && (reached_q || (round_diff(base_i, r_swap_q) >= 0));
  assign request = swap_req_i && !pending_q;

  assign complete_pending = pending_q && ((reached && !old_in_use) || restart_i);
  assign complete_now = request && !newest_valid_i && !old_in_use;
  assign done = complete_pending || complete_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      pending_q <= 1'b0;
      reached_q <= 1'b0;
      r_swap_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= done;
      reached_q <= reached && !complete_pending;
      if (done) begin
        active_q <= !active_q;
      end
      if (request) begin
        pending_q <= !complete_now;
        r_swap_q  <= newest_valid_i ? newest_round_i + zq_round_t'(1) : base_i;
      end else if (complete_pending) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    counter_inc_o = '0;
    counter_inc_o[ZqCntSwaps] = zq_inc_t'(done_q);
  end

  assign active_bank_o = active_q;
  assign swap_pending_o = pending_q;
  assign swap_reached_o = reached;
  assign r_swap_o = r_swap_q;
  assign swap_done_o = done_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  a_request_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_req_i |-> !pending_q)
  else $error("zq_epoch: swap request while a swap is pending");

  a_request_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(swap_req_i && restart_i))
  else $error("zq_epoch: swap request and restart in one cycle");

  a_r_swap_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q && !swap_req_i |=> $stable(
      r_swap_q
  ))
  else $error("zq_epoch: R_swap changed while pending");

  a_flip_on_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(active_q) |-> done_q)
  else $error("zq_epoch: active bank changed without a completed swap");

  a_done_reached :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      complete_pending && !restart_i |-> reached && !old_in_use)
  else $error("zq_epoch: swap completed before the window passed R_swap");

  a_reached_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reached && !done && !swap_req_i && !restart_i |=> reached)
  else $error("zq_epoch: round condition lost while the swap is pending");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
