// Round timers of the shot tagger.
module zq_tagger_timer
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgIq,
    localparam int unsigned Held = Cfg.held_rounds,
    localparam int unsigned CtxW = $clog2(Held),
    localparam int unsigned SpanW = CtxW + 1,
    localparam int unsigned DeadlineW = ZqTimeoutW + 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  restart_i,
    input  logic [ DeadlineW-1:0] time_i,
    input  logic [ZqTimeoutW-1:0] timeout_i,
    // deadline of the point in the lookup stage
    output logic [ DeadlineW-1:0] point_deadline_o,
    // rounds opened by the entry deciding now, with its deadline
    input  logic [      Held-1:0] opens_i,
    input  logic [ DeadlineW-1:0] open_deadline_i,
    // window state: closed flags and the timer's copies of the window ends
    input  logic [      Held-1:0] closed_i,
    input  logic [     SpanW-1:0] timer_base_i,
    input  logic [     SpanW-1:0] timer_next_i,
    output logic [      Held-1:0] timeout_close_o
);

  typedef logic [Held-1:0] ctx_vec_t;
  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [SpanW-1:0] span_t;
  typedef logic [DeadlineW-1:0] deadline_t;

  function automatic ctx_vec_t from_context(ctx_t first);
    ctx_vec_t above;
    for (int unsigned i = 0; i < Held; i++) begin
      above[i] = ctx_t'(i) >= first;
    end
    return above;
  endfunction

  // Lowest set bit. The prefix OR is written out as a tree, as synthesis builds the usual
  // value & -value as a ripple chain when it sees time to spare.
  function automatic logic [2*Held-1:0] lowest(logic [2*Held-1:0] value);
    logic [2*Held-1:0] seen;
    seen = value;
    for (int unsigned step = 1; step < 2 * Held; step *= 2) begin
      seen |= seen << step;
    end
    return value & ~(seen << 1);
  endfunction

  // The window's closed flags and the low bits of the time, under the names they have in the tagger
  ctx_vec_t  closed_q;
  deadline_t time_q;

  assign closed_q = closed_i;
  assign time_q   = time_i;

  // POINT DEADLINE
  // Deadline of the point, time + timeout + 1. The add is split in two, so that synthesis does
  // not build it as one ripple chain.
  deadline_t lookup_deadline_d;

  zq_split_add #(
      .Width(DeadlineW),
      .LowW (DeadlineW / 2)
  ) u_deadline (
      .a_i    (time_q),
      .b_i    (deadline_t'(timeout_i)),
      .carry_i(1'b1),
      .sum_o  (lookup_deadline_d)
  );

  // DEADLINES OF THE OPENED ROUNDS
  deadline_t deadline_q[Held];

  for (genvar c = 0; c < Held; c++) begin : g_deadline
    always_ff @(posedge clk_i) begin
      if (opens_i[c]) begin
        deadline_q[c] <= open_deadline_i;
      end
    end
  end

  // TIMER
  // Only the oldest open round is checked, skipping the one already in the compare stage.
  ctx_vec_t timer_held;
  ctx_vec_t timer_candidates;
  ctx_vec_t timer_oldest;
  logic timer_valid_q;
  ctx_vec_t timer_onehot_q;
  deadline_t timer_deadline;
  deadline_t timer_slack;
  logic timer_due;
  ctx_vec_t timeout_close;
  span_t timer_held_count;
  ctx_t timer_base_ctx;
  ctx_vec_t timer_from_base;
  ctx_vec_t timer_from_next;
  ctx_vec_t timer_upper;
  logic [2*Held-1:0] timer_first;
  span_t timer_base_q;
  span_t timer_next_q;

  assign timer_base_q = timer_base_i;
  assign timer_next_q = timer_next_i;

  assign timer_held_count = timer_next_q - timer_base_q;
  assign timer_base_ctx = timer_base_q[CtxW-1:0];
  assign timer_from_base = from_context(timer_base_ctx);
  assign timer_from_next = from_context(timer_next_q[CtxW-1:0]);

  // Held rounds run from the base up to the next round to open and can wrap past the last
  // context. The oldest candidate is the first at or above the base, else the first below it.
  // Both are searched as one vector of twice the width, so that no select over every context
  // waits on whether a candidate lies above the base.
  always_comb begin
    if (timer_held_count == '0) begin
      timer_held = '0;
    end else if (timer_held_count[CtxW]) begin
      timer_held = '1;
    end else if (timer_base_ctx < timer_next_q[CtxW-1:0]) begin
      timer_held = timer_from_base & ~timer_from_next;
    end else begin
      timer_held = timer_from_base | ~timer_from_next;
    end

    timer_candidates = ~closed_q;
    if (timer_valid_q) begin
      timer_candidates &= ~timer_onehot_q;
    end
    timer_candidates &= timer_held;
    timer_upper  = timer_candidates & timer_from_base;
    timer_first  = lowest({timer_candidates, timer_upper});
    timer_oldest = timer_first[Held-1:0] | timer_first[2*Held-1:Held];
  end

  always_comb begin
    timer_deadline = '0;
    for (int unsigned c = 0; c < Held; c++) begin
      timer_deadline |= deadline_q[c] & {DeadlineW{timer_onehot_q[c]}};
    end
  end

  assign timer_slack = time_q[DeadlineW-1:0] - timer_deadline;
  assign timer_due = timer_valid_q && !timer_slack[DeadlineW-1];
  assign timeout_close = timer_due ? timer_onehot_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_valid_q  <= 1'b0;
      timer_onehot_q <= '0;
    end else begin
      timer_valid_q  <= (timer_candidates != '0) && !restart_i;
      timer_onehot_q <= timer_oldest;
    end
  end

  // OUTPUTS
  assign point_deadline_o = lookup_deadline_d;
  assign timeout_close_o  = timeout_close;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */

  // Held contexts by their definition: the rounds from the base up to the next round to open.
  ctx_vec_t held_vec;

  always_comb begin
    for (int unsigned i = 0; i < Held; i++) begin
      held_vec[i] = span_t'(ctx_t'(ctx_t'(i) - timer_base_ctx)) < timer_held_count;
    end
  end

  a_split_deadline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_deadline_d == time_q[DeadlineW-1:0] + deadline_t'(timeout_i) + deadline_t'(1))
  else $error("zq_tagger_timer: split deadline disagrees with the whole sum");

  a_timer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timer_held == held_vec)
  else $error("zq_tagger_timer: timer and window disagree on the held rounds");

  // Timer: an entry accepted TIMEOUT + 24 cycles after the opening one decides TimerLate cycles
  // past the deadline and must find its round closed, so no round may be open from then on.
  localparam int unsigned TimerLate = 25;

  logic timer_overdue;
  deadline_t overdue_slack;

  always_comb begin
    timer_overdue = 1'b0;
    for (int unsigned c = 0; c < Held; c++) begin
      overdue_slack = time_q[DeadlineW-1:0] - deadline_q[c];
      if (held_vec[c] && !closed_q[c] && !overdue_slack[DeadlineW-1] &&
          (overdue_slack >= deadline_t'(TimerLate))) begin
        timer_overdue = 1'b1;
      end
    end
  end

  a_timer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !timer_overdue)
  else $error("zq_tagger_timer: a round stayed open more than TIMEOUT + 24 cycles");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
