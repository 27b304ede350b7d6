// Trigger bank, range verdict and highest round at acceptance, and records in flight per bank.
module zq_trig_select
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgAdc
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic          [ ZqFeedlines-1:0] trig_valid_i,
    input  zq_trigger_t   [ ZqFeedlines-1:0] trig_i,
    input  logic          [ ZqFeedlines-1:0] trig_ready_i,
    input  logic                             active_bank_i,
    input  logic                             swap_pending_i,
    input  logic                             swap_reached_i,
    input  zq_round_t                        r_swap_i,
    input  zq_round_t                        base_i,
    input  zq_map_entry_t [Cfg.channels-1:0] map_i,
    input  logic                             resync_i,
    input  zq_round_t                        resync_round_i,
    input  logic                             restart_i,
    input  logic          [ ZqFeedlines-1:0] lane_enter_valid_i,
    input  logic          [ ZqFeedlines-1:0] lane_enter_bank_i,
    output logic          [ ZqFeedlines-1:0] bank_o,
    output logic          [ ZqFeedlines-1:0] swap_late_o,
    output logic          [ ZqFeedlines-1:0] out_of_range_o,
    output logic                             newest_valid_o,
    output zq_round_t                        newest_round_o,
    output logic                             bank_select_valid_o,
    output logic                             bank_select_o,
    output logic          [             1:0] inflight_o,
    output logic                             busy_o
);

  localparam int unsigned F = ZqFeedlines;
  localparam int unsigned Candidates = F + 1;  // the triggers, then the highest round so far
  localparam int unsigned SpanW = $clog2(Cfg.held_rounds);
  localparam int unsigned HighW = ZqRoundW - SpanW;
  localparam int unsigned Banks = 2;
  localparam int unsigned AddW = $clog2(F * ZqTones + 1);
  localparam int unsigned LeaveW = $clog2(F + 1);

  typedef logic [ZqInflightW-1:0] inflight_t;
  typedef logic [AddW-1:0] add_t;
  typedef logic [LeaveW-1:0] leave_t;

  if (Cfg.held_rounds != (1 << SpanW)) begin : g_bad_span
    $error("zq_trig_select: the held rounds must be a power of two");
  end

  if (Cfg.channels < F * ZqTones) begin : g_bad_channels
    $error("zq_trig_select: the channel map must cover every tone of every feedline");
  end

  logic [F-1:0] accept;
  logic [F-1:0] in_window;
  logic [F-1:0] far;
  logic [F-1:0] mapped;
  logic [F-1:0][ZqToneCountW-1:0] records;

  zq_round_t highest_q;
  logic highest_valid_q;

  // PER PORT DECISIONS
  logic [HighW-1:0] base_high;
  logic [HighW-1:0] base_high_next;

  assign base_high = base_i[ZqRoundW-1:SpanW];
  assign base_high_next = base_high + HighW'(1);

  for (genvar f = 0; f < F; f++) begin : g_port
    logic borrow;
    logic [HighW-1:0] high;
    logic [HighW-1:0] high_step;
    logic [HighW-1:0] high_step_next;
    logic [ZqTones-1:0] enabled;

    for (genvar t = 0; t < ZqTones; t++) begin : g_tone
      assign enabled[t] = map_i[f*ZqTones+t].enable;
    end

    assign accept[f] = trig_valid_i[f] && trig_ready_i[f];
    // The round distance is split at the window size: its high part is the high round less the
    // high base and the low part's borrow. Both candidates are formed while the borrow settles,
    // which keeps a full 16-bit subtract off the path from the trigger ports.
    assign borrow = trig_i[f].round[SpanW-1:0] < base_i[SpanW-1:0];
    assign high = trig_i[f].round[ZqRoundW-1:SpanW];
    assign high_step = high - base_high;
    assign high_step_next = high - base_high_next;
    assign in_window[f] = borrow ? (high == base_high_next) : (high == base_high);
    assign far[f] = borrow ? (!high_step_next[HighW-1] && (high_step_next != '0)) :
        (!high_step[HighW-1] && (high_step != '0));
    assign mapped[f] = |(trig_i[f].tone_mask & enabled);
    assign records[f] = ZqToneCountW'($countones(trig_i[f].tone_mask));

    assign bank_o[f] = bank_for_round(active_bank_i, swap_pending_i, r_swap_i, trig_i[f].round);
    assign swap_late_o[f] = swap_late_for_round(swap_reached_i, r_swap_i, trig_i[f].round);
    assign out_of_range_o[f] = far[f];
  end

  // ACCEPTED TRIGGERS
  // Each accepted trigger is registered before it reaches the highest round or the in-flight
  // count, so that no path runs from the trigger ports into an adder or into zq_epoch. The top
  // holds every trigger ready low in the cycle in which a swap request reaches zq_epoch, so the
  // registered view still counts every trigger accepted before the request.
  logic [F-1:0] cand_valid_q;
  zq_round_t [F-1:0] cand_round_q;
  logic [F-1:0] accept_q;
  logic [F-1:0] bank_q;
  logic [F-1:0] swap_late_q;
  logic [F-1:0][ZqToneCountW-1:0] records_q;
  logic resync_q;
  zq_round_t resync_round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= '0;
      cand_round_q <= '0;
      accept_q <= '0;
      bank_q <= '0;
      swap_late_q <= '0;
      records_q <= '0;
      resync_q <= 1'b0;
      resync_round_q <= '0;
    end else begin
      cand_valid_q <= restart_i ? '0 : accept & in_window & mapped;
      accept_q <= accept;
      bank_q <= bank_o;
      swap_late_q <= swap_late_o;
      resync_q <= resync_i && !restart_i;
      for (int f = 0; f < F; f++) begin
        if (accept[f]) begin
          cand_round_q[f] <= trig_i[f].round;
          records_q[f] <= records[f];
        end
      end
      if (resync_i) begin
        resync_round_q <= resync_round_i;
      end
    end
  end

  // HIGHEST ROUND
  // Every pair is compared at once and the latest valid candidate is selected one-hot, the lowest
  // index on a tie, so the selection is one subtract deep.
  logic [Candidates-1:0] cand_valid;
  zq_round_t [Candidates-1:0] cand_round;
  logic [Candidates-1:0][Candidates-1:0] not_before;  // [i][j]: round i is not before round j
  logic [Candidates-1:0] winner;

  assign cand_valid[F-1:0] = cand_valid_q;
  assign cand_round[F-1:0] = cand_round_q;
  assign cand_valid[F] = resync_q || highest_valid_q;
  assign cand_round[F] = resync_q ? resync_round_q : highest_q;

  for (genvar i = 0; i < Candidates; i++) begin : g_row
    for (genvar j = 0; j < Candidates; j++) begin : g_col
      if (i == j) begin : g_self
        assign not_before[i][j] = 1'b1;
      end else if (i < j) begin : g_upper
        assign not_before[i][j] = round_diff(cand_round[i], cand_round[j]) >= 0;
      end else begin : g_lower
        assign not_before[i][j] = round_diff(cand_round[j], cand_round[i]) < 0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Candidates; i++) begin
      winner[i] = cand_valid[i];
      for (int j = 0; j < Candidates; j++) begin
        if (j < i) begin
          // ties go to j, the lower index
          winner[i] &= !cand_valid[j] || (not_before[i][j] && (cand_round[i] != cand_round[j]));
        end else if (j > i) begin
          winner[i] &= !cand_valid[j] || not_before[i][j];
        end
      end
    end
  end

  always_comb begin
    newest_round_o = '0;
    for (int i = 0; i < Candidates; i++) begin
      newest_round_o |= cand_round[i] & {ZqRoundW{winner[i]}};
    end
  end
  assign newest_valid_o = |cand_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      highest_q <= '0;
      highest_valid_q <= 1'b0;
    end else if (restart_i) begin
      highest_q <= '0;
      highest_valid_q <= 1'b0;
    end else begin
      highest_q <= newest_round_o;
      highest_valid_q <= newest_valid_o;
    end
  end

  // BANK SELECT
  logic [F-1:0] chose_active;

  // A swap-late trigger reads no bank, so it neither chooses one nor counts in flight.
  assign chose_active = accept & ~swap_late_o & ~(bank_o ^{F{active_bank_i}});
  assign bank_select_valid_o = |(accept & ~swap_late_o);
  assign bank_select_o = (|chose_active) ? active_bank_i : !active_bank_i;

  // RECORDS IN FLIGHT
  add_t [Banks-1:0] add;
  logic [Banks-1:0] adding;
  leave_t [Banks-1:0] leave;
  inflight_t [Banks-1:0] count_q;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      add[b] = '0;
      adding[b] = 1'b0;
      leave[b] = '0;
      for (int f = 0; f < F; f++) begin
        if (accept_q[f] && !swap_late_q[f] && (bank_q[f] == 1'(b))) begin
          add[b] += add_t'(records_q[f]);
          adding[b] |= records_q[f] != '0;
        end
        if (lane_enter_valid_i[f] && (lane_enter_bank_i[f] == 1'(b))) begin
          leave[b] += leave_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        count_q[b] <= count_q[b] + inflight_t'(add[b]) - inflight_t'(leave[b]);
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_inflight
    assign inflight_o[b] = (count_q[b] != '0) || adding[b];
  end
  assign busy_o = |inflight_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  logic [Banks-1:0][ZqInflightW:0] count_next;

  for (genvar b = 0; b < Banks; b++) begin : g_count_check
    assign count_next[b] = {1'b0, count_q[b]} + (ZqInflightW + 1)'(add[b]);

    a_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_next[b] >= (ZqInflightW + 1)'(leave[b]))
    else $error("zq_trig_select: more lane entries than records in flight of bank %0d", b);

    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !count_next[b][ZqInflightW])
    else $error("zq_trig_select: in-flight count of bank %0d overflows", b);
  end

  // Bank of a trigger while a swap is pending: the bank left by the swap below R_swap, the other
  // one at or above it. The bank left is the active bank before the request.
  logic old_bank_q;
  logic [F-1:0] swap_bank_wrong;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_bank_q <= 1'b0;
    end else if (!swap_pending_i) begin
      old_bank_q <= active_bank_i;
    end
  end

  for (genvar f = 0; f < F; f++) begin : g_swap_bank
    zq_round_t swap_distance;

    assign swap_distance = trig_i[f].round - r_swap_i;
    assign swap_bank_wrong[f] = accept[f] && !swap_late_o[f] && swap_pending_i &&
        bank_o[f] != (swap_distance[ZqRoundW-1] ? old_bank_q : !old_bank_q);
  end

  a_swap_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_bank_wrong == '0)
  else $error("zq_trig_select: trigger reads the wrong bank with R_swap %0d pending", r_swap_i);

  a_one_winner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      winner
  ) == (newest_valid_o ? 1 : 0))
  else $error("zq_trig_select: highest round not selected one-hot");

  a_restart_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_i |-> !(|cand_valid_q) && !resync_q)
  else $error("zq_trig_select: restart right after a trigger in range or a resynchronisation");

  a_restart_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_i |-> !(|accept) && !resync_i)
  else $error("zq_trig_select: restart with a trigger accepted or a resynchronisation");

  a_ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(accept))
  else $error("zq_trig_select: trigger handshake unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
