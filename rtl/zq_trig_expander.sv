// Trigger expander: queues every feedline's accepted triggers and grants one tone entry per clock.
module zq_trig_expander
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgAdc
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               restart_i,
    input  zq_map_entry_t   [Cfg.channels-1:0] map_i,
    input  logic            [ ZqFeedlines-1:0] entry_valid_i,
    input  zq_trig_entry_t  [ ZqFeedlines-1:0] entry_i,
    output logic            [ ZqFeedlines-1:0] entry_ready_o,
    input  logic            [ ZqFeedlines-1:0] enter_overrun_i,
    output logic            [ ZqFeedlines-1:0] room_o,
    output logic                               point_valid_o,
    output zq_point_t                          point_o,
    output zq_entry_info_t                     info_o,
    output logic            [ ZqFeedlines-1:0] desc_valid_o,
    output zq_window_desc_t [ ZqFeedlines-1:0] desc_o,
    output logic                               busy_o
);

  localparam int unsigned F = ZqFeedlines;
  localparam int unsigned Classes = 2;
  localparam int unsigned ClassWindow = 0;
  localparam int unsigned ClassOverrun = 1;
  localparam int unsigned WindowCntW = $clog2(ZqExpWindowDepth + 1);
  localparam int unsigned OverrunCntW = $clog2(ZqExpOverrunDepth + 1);
  localparam int unsigned CreditCntW = $clog2(ZqJoinOverrunDepth + 1);
  localparam logic [1:0] LastFeedline = 2'(F - 1);

  typedef logic [1:0] feedline_t;
  typedef logic [ZqTones-1:0] tones_t;

  if (F != 4) begin : g_bad_feedlines
    $error("zq_trig_expander: the round robin is written for four feedlines");
  end

  if (Cfg.channels < F * ZqTones) begin : g_bad_channels
    $error("zq_trig_expander: the channel map must cover every tone of every feedline");
  end

  // Heads of the two queues of every feedline, [class][feedline]
  logic [Classes-1:0][F-1:0] head_valid;
  zq_trig_entry_t [Classes-1:0][F-1:0] head;
  logic [Classes-1:0][F-1:0] pop;
  logic [Classes-1:0][F-1:0] push;
  logic [Classes-1:0][F-1:0] push_room;
  tones_t [Classes-1:0][F-1:0] granted_q;  // tones of the head trigger already granted
  tones_t [Classes-1:0][F-1:0] remaining;
  tones_t [Classes-1:0][F-1:0] next_tone;  // one-hot, lowest remaining tone
  logic [Classes-1:0][F-1:0] last_tone;
  tones_t [F-1:0] enabled;
  tones_t [Classes-1:0][F-1:0] lead_tone;  // one-hot, lowest enabled tone of the mask
  logic [Classes-1:0][F-1:0] lead;

  // QUEUES
  for (genvar f = 0; f < F; f++) begin : g_feedline
    logic [WindowCntW-1:0] window_count;
    logic [OverrunCntW-1:0] overrun_count;
    logic has_tones;
    logic offer_window;
    logic offer_overrun;

    assign has_tones = entry_i[f].trig.tone_mask != '0;
    assign push[ClassWindow][f] = entry_valid_i[f] && has_tones && !entry_i[f].overrun;
    assign push[ClassOverrun][f] = entry_valid_i[f] && has_tones && entry_i[f].overrun;
    assign entry_ready_o[f] = 1'b1;

    zq_fifo #(
        .T    (zq_trig_entry_t),
        .Depth(ZqExpWindowDepth)
    ) u_window_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (push[ClassWindow][f]),
        .in_ready_o (push_room[ClassWindow][f]),
        .in_data_i  (entry_i[f]),
        .out_valid_o(head_valid[ClassWindow][f]),
        .out_ready_i(pop[ClassWindow][f]),
        .out_data_o (head[ClassWindow][f]),
        .count_o    (window_count)
    );

    zq_fifo #(
        .T    (zq_trig_entry_t),
        .Depth(ZqExpOverrunDepth)
    ) u_overrun_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (push[ClassOverrun][f]),
        .in_ready_o (push_room[ClassOverrun][f]),
        .in_data_i  (entry_i[f]),
        .out_valid_o(head_valid[ClassOverrun][f]),
        .out_ready_i(pop[ClassOverrun][f]),
        .out_data_o (head[ClassOverrun][f]),
        .count_o    (overrun_count)
    );

    // A trigger accepted now is offered next cycle, and its class is not known before. Room is
    // therefore kept in both queues for it, after the entry offered now; grants of this cycle
    // are not counted, which keeps the path to the trigger ready short.
    assign offer_window = push[ClassWindow][f];
    assign offer_overrun = push[ClassOverrun][f];
    assign room_o[f] =
        (window_count + WindowCntW'(offer_window) < WindowCntW'(ZqExpWindowDepth)) &&
        (overrun_count + OverrunCntW'(offer_overrun) < OverrunCntW'(ZqExpOverrunDepth));

    // WINDOW DESCRIPTORS
    assign desc_valid_o[f] = entry_valid_i[f] && !entry_i[f].overrun;
    assign desc_o[f].records = ZqToneCountW'($countones(entry_i[f].trig.tone_mask));
    assign desc_o[f].bank = entry_i[f].bank;
  end

  // TONE OF EACH HEAD
  // The channel map is static while triggers are queued, so the lead tone of a head holds.
  for (genvar f = 0; f < F; f++) begin : g_enabled
    for (genvar t = 0; t < ZqTones; t++) begin : g_tone
      assign enabled[f][t] = map_i[f*ZqTones+t].enable;
    end
  end

  for (genvar c = 0; c < Classes; c++) begin : g_class_tone
    for (genvar f = 0; f < F; f++) begin : g_head_tone
      tones_t mapped;

      assign remaining[c][f] = head[c][f].trig.tone_mask & ~granted_q[c][f];
      assign next_tone[c][f] = remaining[c][f] & (~remaining[c][f] + tones_t'(1));
      assign last_tone[c][f] = (remaining[c][f] & ~next_tone[c][f]) == '0;
      assign mapped = head[c][f].trig.tone_mask & enabled[f];
      assign lead_tone[c][f] = mapped & (~mapped + tones_t'(1));
      assign lead[c][f] = (next_tone[c][f] & lead_tone[c][f]) != '0;
    end
  end

  // OVERRUN CREDIT
  // Entries granted and not yet in their lane, never more than the join's OVERRUN FIFO holds.
  logic [F-1:0][CreditCntW-1:0] outstanding_q;
  logic [F-1:0] credit;
  logic [F-1:0] overrun_granted;

  for (genvar f = 0; f < F; f++) begin : g_credit
    logic [CreditCntW-1:0] kept, raised;

    // Both sums come from registers, so the grant only selects between them.
    assign kept = outstanding_q[f] - CreditCntW'(enter_overrun_i[f]);
    assign raised = kept + CreditCntW'(1);
    assign credit[f] = outstanding_q[f] < CreditCntW'(ZqJoinOverrunDepth);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q[f] <= '0;
      end else begin
        outstanding_q[f] <= overrun_granted[f] ? raised : kept;
      end
    end
  end

  // ARBITRATION
  // A window head wins over every OVERRUN head, and an OVERRUN head takes part only while its
  // feedline has credit. Within a class the search starts after the feedline granted last.
  feedline_t [Classes-1:0] pointer_q;
  logic [Classes-1:0][F-1:0] eligible;
  logic [Classes-1:0][F-1:0] class_pick;  // one-hot
  logic [Classes-1:0] class_any;
  logic grant;
  logic grant_class;
  feedline_t grant_feedline;

  assign eligible[ClassWindow]  = head_valid[ClassWindow];
  assign eligible[ClassOverrun] = head_valid[ClassOverrun] & credit;

  for (genvar c = 0; c < Classes; c++) begin : g_class_pick
    always_comb begin
      feedline_t candidate;
      class_pick[c] = '0;
      for (int step = F; step >= 1; step--) begin
        candidate = pointer_q[c] + feedline_t'(step);
        if (eligible[c][candidate]) begin
          class_pick[c] = '0;
          class_pick[c][candidate] = 1'b1;
        end
      end
    end
    assign class_any[c] = |eligible[c];
  end

  assign grant = |class_any;
  assign grant_class = !class_any[ClassWindow];
  assign overrun_granted = class_any[ClassWindow] ? '0 : class_pick[ClassOverrun];

  always_comb begin
    grant_feedline = '0;
    for (int f = 0; f < F; f++) begin
      if (class_pick[grant_class][f]) begin
        grant_feedline = feedline_t'(f);
      end
    end
  end

  for (genvar c = 0; c < Classes; c++) begin : g_class_pop
    for (genvar f = 0; f < F; f++) begin : g_pop
      logic granted_here;

      assign granted_here = grant && (grant_class == 1'(c)) && class_pick[c][f];
      assign pop[c][f] = granted_here && last_tone[c][f];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          granted_q[c][f] <= '0;
        end else if (pop[c][f]) begin
          granted_q[c][f] <= '0;
        end else if (granted_here) begin
          granted_q[c][f] <= granted_q[c][f] | next_tone[c][f];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= {Classes{LastFeedline}};
    end else if (restart_i) begin
      pointer_q <= {Classes{LastFeedline}};
    end else if (grant) begin
      pointer_q[grant_class] <= grant_feedline;
    end
  end

  // ENTRY OUT
  zq_trig_entry_t granted_entry;
  tones_t granted_tone;
  logic granted_lead;
  logic [ZqToneW-1:0] tone_index;
  logic point_valid_q;
  zq_point_t point_q;
  zq_entry_info_t info_q;

  assign granted_entry = head[grant_class][grant_feedline];
  assign granted_tone  = next_tone[grant_class][grant_feedline];
  assign granted_lead  = lead[grant_class][grant_feedline];

  always_comb begin
    tone_index = '0;
    for (int t = 0; t < ZqTones; t++) begin
      if (granted_tone[t]) begin
        tone_index = ZqToneW'(t);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_valid_q <= 1'b0;
    end else begin
      point_valid_q <= grant;
    end
  end

  // Payload registers load only with a grant and are not reset.
  always_ff @(posedge clk_i) begin
    if (grant) begin
      point_q.reserved <= '0;
      point_q.prepared <= granted_entry.trig.prepared;
      point_q.final_round <= granted_entry.trig.final_round;
      point_q.round <= granted_entry.trig.round;
      point_q.channel <= ZqChannelW'({grant_feedline, tone_index});
      point_q.q <= '0;
      point_q.i <= '0;
      info_q.timestamp <= granted_entry.timestamp;
      info_q.bank <= granted_entry.bank;
      info_q.overrun <= granted_entry.overrun;
      info_q.swap_late <= granted_entry.swap_late;
      info_q.out_of_range <= granted_entry.out_of_range;
      info_q.lead <= granted_lead;
    end
  end

  assign point_valid_o = point_valid_q;
  assign point_o = point_q;
  assign info_o = info_q;
  assign busy_o = (|head_valid) || point_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar c = 0; c < Classes; c++) begin : g_class_check
    for (genvar f = 0; f < F; f++) begin : g_check
      a_push_room :
      assert property (@(posedge clk_i) disable iff (!rst_ni) push[c][f] |-> push_room[c][f])
      else $error("zq_trig_expander: queue %0d of feedline %0d full at a push", c, f);

      a_head_tones :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          head_valid[c][f] |-> remaining[c][f] != '0)
      else $error("zq_trig_expander: queued trigger of feedline %0d without a tone left", f);
    end
  end

  a_one_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> $onehot(
      class_pick[grant_class]
  ))
  else $error("zq_trig_expander: grant not one-hot");

  a_restart_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_i |-> !(|head_valid) && !(|entry_valid_i) && outstanding_q == '0)
  else $error("zq_trig_expander: restart with triggers queued or OVERRUN records on the way");

  for (genvar f = 0; f < F; f++) begin : g_credit_check
    a_credit_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        outstanding_q[f] <= CreditCntW'(ZqJoinOverrunDepth))
    else
      $error(
          "zq_trig_expander: %0d OVERRUN entries of feedline %0d on the way", outstanding_q[f], f
      );

    a_credit_return :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enter_overrun_i[f] |-> outstanding_q[f] != '0)
    else $error("zq_trig_expander: OVERRUN lane entry of feedline %0d that was never granted", f);
  end

  a_lead_mapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      point_valid_o && info_o.lead |-> map_i[point_o.channel[$clog2(
      Cfg.channels
  )-1:0]].enable)
  else $error("zq_trig_expander: lead entry on a disabled channel");

  a_entry_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {entry_valid_i, enter_overrun_i}
  ))
  else $error("zq_trig_expander: entry valid or OVERRUN lane entry unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
