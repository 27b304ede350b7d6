// Shot tagger: tags every point, keeps the held rounds and hands closed rounds over in order.
module zq_shot_tagger
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgIq
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               point_valid_i,
    input  zq_point_t                          point_i,
    input  zq_entry_info_t                     info_i,
    input  zq_map_entry_t   [Cfg.channels-1:0] map_i,
    input  logic            [    ZqCountW-1:0] check_count_i,
    input  logic            [    ZqCountW-1:0] data_count_i,
    input  logic            [  ZqTimeoutW-1:0] timeout_i,
    input  zq_round_t                          round_start_i,
    input  logic                               restart_i,
    input  logic                               active_bank_i,
    input  logic                               swap_pending_i,
    input  logic                               swap_reached_i,
    input  zq_round_t                          r_swap_i,
    output logic                               rec_valid_o,
    output zq_record_t                         rec_o,
    output logic                               close_valid_o,
    output zq_close_t                          close_o,
    output logic            [   2**ZqPosW-1:0] close_mask_o,
    output zq_round_t                          base_o,
    output logic                               newest_valid_o,
    output zq_round_t                          newest_round_o,
    output logic                               held_o,
    output logic                               busy_o,
    output logic                               bank_select_valid_o,
    output logic                               bank_select_o,
    output logic                               resync_o,
    output zq_round_t                          resync_round_o,
    input  logic            [ ZqFeedlines-1:0] out_of_step_clear_i,
    output logic            [ ZqFeedlines-1:0] out_of_step_set_o,
    output zq_counter_inc_t                    counter_inc_o
);

  localparam int unsigned Held = Cfg.held_rounds;
  localparam int unsigned Open = Cfg.open_rounds;
  localparam int unsigned Positions = Cfg.channels;
  localparam int unsigned CtxW = $clog2(Held);
  localparam int unsigned SpanW = CtxW + 1;
  localparam int unsigned PosIdxW = $clog2(Positions);
  localparam int unsigned DeadlineW = ZqTimeoutW + 1;
  localparam int unsigned MaskW = 2 ** ZqPosW;
  localparam int unsigned Groups = (Cfg.build == ZqBuildAdc) ? ZqFeedlines : 1;

  if ((Held != (1 << CtxW)) || (Open >= Held) || (Open < 1)) begin : g_bad_rounds
    $error("zq_shot_tagger: held rounds must be a power of two above the open rounds");
  end
  if ((Positions > MaskW) || (Positions != (1 << PosIdxW))) begin : g_bad_positions
    $error("zq_shot_tagger: channels must be a power of two up to %0d", MaskW);
  end

  typedef logic [Held-1:0] ctx_vec_t;
  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [SpanW-1:0] span_t;
  typedef logic [DeadlineW-1:0] deadline_t;
  typedef logic [Positions-1:0] row_t;
  typedef logic [ZqCountW-1:0] count_t;
  typedef logic [ZqSlotW-1:0] slot_t;
  typedef logic [Groups-1:0] group_t;

  // Views of the window that the decide stage can meet, by what the previous entry did.
  localparam int unsigned BaseKept = 0;
  localparam int unsigned BaseAdvanced = 1;
  localparam int unsigned BaseResync = 2;
  localparam int unsigned BaseViews = 3;
  localparam int unsigned NextKept = 0;
  localparam int unsigned NextMoved = 1;
  localparam int unsigned NextViews = 2;

  typedef struct packed {
    logic     late;
    logic     out_of_range;
    logic     beyond;        // at least Held rounds past the window base
    ctx_vec_t force_close;
  } base_view_t;

  typedef struct packed {
    logic     opened;
    ctx_vec_t opens;
  } next_view_t;

  typedef struct packed {
    zq_tag_entry_t              entry;
    zq_round_t                  round_next;
    deadline_t                  deadline;
    logic                       arrived;
    base_view_t [BaseViews-1:0] base_view;
    next_view_t [NextViews-1:0] next_view;
    logic                       chain_stored;
    logic                       chain_last;
    logic                       same_group_last;
    group_t                     group_select;
    ctx_vec_t                   ctx_select;
  } read_t;

  // ROUND ARITHMETIC
  function automatic ctx_vec_t rotate_left(ctx_vec_t value, ctx_t amount);
    ctx_vec_t rotated;
    for (int unsigned i = 0; i < Held; i++) begin
      rotated[i] = value[ctx_t'(i)-amount];
    end
    return rotated;
  endfunction

  // Contexts of the count rounds that end with the round held in context last.
  function automatic ctx_vec_t round_band(ctx_t last, span_t count);
    ctx_vec_t below;
    ctx_vec_t mirrored;
    for (int unsigned i = 0; i < Held; i++) begin
      below[i] = span_t'(i) < count;
    end
    for (int unsigned j = 0; j < Held; j++) begin
      mirrored[j] = below[(Held-j)%Held];
    end
    return rotate_left(mirrored, last);
  endfunction

  // Distance is diff(round, h), and last_forced is the context of round - Open. A far entry is
  // out of range wherever its round lies, but only an entry beyond the window can complete a
  // resynchronisation.
  function automatic base_view_t view_base(zq_round_t distance, ctx_t last_forced,
                                           logic far_trigger);
    base_view_t view;
    view.late = distance[ZqRoundW-1];
    view.beyond = !distance[ZqRoundW-1] && (distance[ZqRoundW-2:CtxW] != '0);
    view.out_of_range = view.beyond || far_trigger;
    view.force_close = '0;
    if (!view.late && !view.out_of_range && (distance[CtxW-1:0] >= CtxW'(Open))) begin
      view.force_close = round_band(last_forced, span_t'(distance[CtxW-1:0]) - span_t'(Open - 1));
    end
    return view;
  endfunction

  // Distance is diff(round, next round to open).
  function automatic next_view_t view_next(zq_round_t distance, ctx_t last);
    next_view_t view;
    view.opened = distance[ZqRoundW-1];
    view.opens  = '0;
    if (!view.opened && (distance[ZqRoundW-2:CtxW] == '0)) begin
      view.opens = round_band(last, span_t'(distance[CtxW-1:0]) + span_t'(1));
    end
    return view;
  endfunction

  // WINDOW AND CONTEXT STATE
  // Kept by the units below, and named here as the registers there.
  zq_round_t base_q;
  zq_round_t next_q;
  zq_round_t newest_q;
  logic newest_valid_q;
  ctx_vec_t closed_q;
  ctx_vec_t kind_known_q;
  ctx_vec_t kind_final_q;
  count_t [Held-1:0] count_q;
  group_t oor_valid_q;
  zq_round_t [Groups-1:0] oor_round_q;
  slot_t slot_offset_q;
  span_t held_count;
  span_t timer_base_q;
  span_t timer_next_q;
  zq_round_t window_base_q;
  logic handover;
  ctx_vec_t free;
  zq_round_t skip_first;
  count_t base_count;
  row_t base_mask;
  logic base_final;
  logic skip_pending_q;
  ctx_vec_t timeout_close;
  count_t expect_check_q;
  count_t expect_final_q;
  count_t almost_check_q;  // counts one short of the expected ones
  count_t almost_final_q;
  logic [ZqTimeW-1:0] time_q;
  logic [ZqShotW-1:0] shot_q;

  // PIPELINE
  read_t read_q;
  logic read_valid_q;
  zq_tag_entry_t entry;
  zq_round_t decide_round;

  // Copy of the deciding round for the lookup stage's distances, as the original also indexes the
  // context state and carries a heavy load.
  (* keep *) zq_round_t read_round_q;

  // LOOKUP STAGE
  zq_tag_entry_t lookup_q;
  logic lookup_valid_q;
  zq_round_t lookup_round_q;
  ctx_vec_t lookup_ctx_q;
  deadline_t lookup_deadline_d;
  deadline_t lookup_deadline_q;
  zq_tag_distance_t distance_q;
  logic decide_mapped;

  zq_tagger_lookup #(
      .Cfg(Cfg)
  ) u_lookup (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .point_valid_i    (point_valid_i),
      .point_i          (point_i),
      .info_i           (info_i),
      .map_i            (map_i),
      .check_count_i    (check_count_i[ZqPosW-1:0]),
      .time_i           (time_q),
      .point_deadline_i (lookup_deadline_d),
      .window_base_i    (window_base_q),
      .next_i           (next_q),
      .read_round_i     (read_round_q),
      .decide_mapped_i  (decide_mapped),
      .decide_lead_i    (entry.lead),
      .decide_group_i   (read_q.group_select),
      .oor_round_i      (oor_round_q),
      .lookup_valid_o   (lookup_valid_q),
      .lookup_o         (lookup_q),
      .lookup_round_o   (lookup_round_q),
      .lookup_ctx_o     (lookup_ctx_q),
      .lookup_deadline_o(lookup_deadline_q),
      .distance_o       (distance_q)
  );

  // READ STAGE
  read_t read_d;
  zq_round_t read_round;
  ctx_t read_ctx;
  ctx_t read_forced_ctx;
  logic read_arrived;
  logic decide_normal;
  logic [ZqPosW-1:0] decide_position;
  zq_round_t base_distance;
  zq_round_t base_ahead_distance;
  zq_round_t next_distance;

  // Own copies of the window moves for the distance selects, kept apart from the decide stage's.
  (* keep *) logic read_resync_q;
  (* keep *) logic read_handover_q;
  (* keep *) logic read_open_q;

  assign read_round = lookup_q.point.round;
  assign read_ctx = read_round[CtxW-1:0];
  assign read_forced_ctx = read_ctx - CtxW'(Open);

  always_comb begin
    read_d.entry = lookup_q;
    read_d.entry.shot = shot_q;
    read_d.round_next = read_round + zq_round_t'(1);
    read_d.deadline = lookup_deadline_q;

    // An arrival marked by the entry now deciding is forwarded.
    read_d.arrived = read_arrived ||
        (decide_normal && distance_q.last_same && (decide_position == lookup_q.position));

    // window distances after the move of the last cycle
    if (read_resync_q) begin
      base_distance = distance_q.decide;
      base_ahead_distance = distance_q.decide_ahead;
    end else if (read_handover_q) begin
      base_distance = distance_q.base_ahead;
      base_ahead_distance = distance_q.base_ahead2;
    end else begin
      base_distance = distance_q.base;
      base_ahead_distance = distance_q.base_ahead;
    end
    next_distance = read_open_q ? distance_q.decide : distance_q.next;

    read_d.base_view[BaseKept] = view_base(base_distance, read_forced_ctx, lookup_q.far_trigger);
    read_d.base_view[BaseAdvanced] =
        view_base(base_ahead_distance, read_forced_ctx, lookup_q.far_trigger);
    read_d.base_view[BaseResync] =
        view_base(distance_q.last, read_forced_ctx, lookup_q.far_trigger);
    read_d.next_view[NextKept] = view_next(next_distance, read_ctx);
    read_d.next_view[NextMoved] = view_next(distance_q.last, read_ctx);

    read_d.chain_stored = distance_q.chain_stored;
    read_d.chain_last = distance_q.chain_last;
    read_d.same_group_last = distance_q.same_group_last;
    read_d.group_select = group_t'(1);
    if (Groups > 1) begin
      read_d.group_select = group_t'(1) << lookup_q.point.channel[ZqToneW+:$clog2(ZqFeedlines)];
    end
    read_d.ctx_select = ctx_vec_t'(1) << lookup_round_q[CtxW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= lookup_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_q) begin
      read_q <= read_d;
      read_round_q <= lookup_round_q;
    end
  end

  // DECIDE STAGE
  ctx_t ctx;
  base_view_t base_view;
  next_view_t next_view;
  logic last_resync_q;
  logic last_handover_q;
  logic last_open_q;
  logic last_mapped_q;
  logic last_oor_q;
  logic last_lead_q;
  logic in_range;
  logic opening;
  logic round_held;
  logic round_closed;
  logic kind_known;
  logic kind_final;
  logic arrived;
  count_t count;
  count_t count_next;
  logic complete;
  logic set_kind;
  logic chain;
  logic resync;
  zq_status_e status;
  ctx_vec_t force_close;
  ctx_vec_t opens;

  assign entry = read_q.entry;
  assign ctx = entry.point.round[CtxW-1:0];
  assign decide_round = entry.point.round;
  assign decide_position = entry.position;

  always_comb begin
    if (last_resync_q) begin
      base_view = read_q.base_view[BaseResync];
    end else if (last_handover_q) begin
      base_view = read_q.base_view[BaseAdvanced];
    end else begin
      base_view = read_q.base_view[BaseKept];
    end
    next_view = last_open_q ? read_q.next_view[NextMoved] : read_q.next_view[NextKept];
  end

  always_comb begin
    in_range = read_valid_q && entry.mapped && !base_view.late && !base_view.out_of_range;
    opening = in_range && !next_view.opened;
    round_held = in_range && next_view.opened;
    round_closed = round_held && ((closed_q & read_q.ctx_select) != '0);
    kind_known = round_held && ((kind_known_q & read_q.ctx_select) != '0);
    kind_final = kind_known ? ((kind_final_q & read_q.ctx_select) != '0) : entry.point.final_round;
    arrived = round_held && read_q.arrived;
    count = '0;
    for (int unsigned c = 0; c < Held; c++) begin
      count |= count_q[c] & {ZqCountW{round_held && read_q.ctx_select[c]}};
    end
    count_next = count + count_t'(1);

    if (!entry.mapped) begin
      status = ZqStUnmapped;
    end else if (base_view.out_of_range) begin
      status = ZqStOutOfRange;
    end else if (base_view.late) begin
      status = ZqStLate;
    end else if (round_closed) begin
      status = arrived ? ZqStDuplicate : ZqStLate;
    end else if (!kind_final && (entry.role == ZqRoleData)) begin
      status = ZqStExtra;
    end else if (arrived) begin
      status = ZqStDuplicate;
    end else begin
      status = ZqStNormal;
    end

    decide_normal = read_valid_q && (status == ZqStNormal);
    complete = decide_normal && (count == (kind_final ? almost_final_q : almost_check_q));
    set_kind = in_range && !round_closed && !kind_known;

    // The pending entry of this group as the entry deciding last cycle left it: cleared by an
    // in-range or LATE status and by a resync, replaced by a lead entry of the same group, and
    // otherwise as stored.
    if (last_mapped_q && (!last_oor_q || last_resync_q)) begin
      chain = 1'b0;
    end else if (last_mapped_q && last_lead_q && read_q.same_group_last) begin
      chain = read_q.chain_last;
    end else begin
      chain = ((oor_valid_q & read_q.group_select) != '0) && read_q.chain_stored;
    end
    resync = read_valid_q && entry.mapped && entry.lead && base_view.beyond && chain;

    force_close = in_range ? base_view.force_close : '0;
    opens = opening ? next_view.opens : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_resync_q <= 1'b0;
      last_handover_q <= 1'b0;
      last_open_q <= 1'b0;
      last_mapped_q <= 1'b0;
      last_oor_q <= 1'b0;
      last_lead_q <= 1'b0;
    end else begin
      last_resync_q <= resync;
      last_handover_q <= handover;
      last_open_q <= opening || resync;
      last_mapped_q <= read_valid_q && entry.mapped;
      last_oor_q <= read_valid_q && (status == ZqStOutOfRange);
      last_lead_q <= entry.lead;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_resync_q <= 1'b0;
      read_handover_q <= 1'b0;
      read_open_q <= 1'b0;
    end else begin
      read_resync_q <= resync;
      read_handover_q <= handover;
      read_open_q <= opening || resync;
    end
  end

  // ADC BUILD: BANK, OVERRUN AND GENERATION
  // An OVERRUN entry on an enabled channel acts on the rounds by the status of the rules, and
  // only its record and counter show OVERRUN.
  logic bank;
  logic swap_late;
  logic overrun;
  zq_gen_t generation;

  if (Cfg.build == ZqBuildAdc) begin : g_adc
    zq_gen_t generation_q;
    logic unused_epoch;

    assign bank = entry.bank;
    assign swap_late = entry.swap_late;
    // A swap-late trigger has no window, and its entries keep the status of the rules.
    assign overrun = entry.overrun && entry.mapped && !entry.swap_late;
    assign generation = generation_q;
    assign unused_epoch = ^{
      active_bank_i, swap_pending_i, swap_reached_i, r_swap_i, entry.far_trigger
    };

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        generation_q <= '0;
      end else if (restart_i || resync) begin
        generation_q <= generation_q + zq_gen_t'(1);
      end
    end

    // Feedlines out of step, by the status of the rules also for OVERRUN and swap-late entries
    zq_tagger_out_of_step u_out_of_step (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .restart_i   (restart_i),
        .lead_valid_i(read_valid_q && entry.lead),
        .feedline_i  (ZqFeedlines'(read_q.group_select)),
        .stray_i     (status inside {ZqStLate, ZqStOutOfRange}),
        .clear_i     (out_of_step_clear_i),
        .set_o       (out_of_step_set_o)
    );
  end else begin : g_iq
    logic unused_entry;

    assign unused_entry = ^{entry.bank, entry.far_trigger, entry.swap_late, out_of_step_clear_i};
    assign out_of_step_set_o = '0;
    assign bank = bank_for_round(active_bank_i, swap_pending_i, r_swap_i, decide_round);
    assign swap_late = swap_late_for_round(swap_reached_i, r_swap_i, decide_round);
    assign overrun = 1'b0;
    assign generation = '0;
  end

  // ROUND TIMERS
  zq_tagger_timer #(
      .Cfg(Cfg)
  ) u_timer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .restart_i       (restart_i),
      .time_i          (time_q[DeadlineW-1:0]),
      .timeout_i       (timeout_i),
      .point_deadline_o(lookup_deadline_d),
      .opens_i         (opens),
      .open_deadline_i (read_q.deadline),
      .closed_i        (closed_q),
      .timer_base_i    (timer_base_q),
      .timer_next_i    (timer_next_q),
      .timeout_close_o (timeout_close)
  );

  // WINDOW AND CONTEXT UPDATE
  logic decide_oor;

  assign decide_mapped = read_valid_q && entry.mapped;
  assign decide_oor = status == ZqStOutOfRange;

  zq_tagger_window #(
      .Cfg(Cfg)
  ) u_window (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .restart_i        (restart_i),
      .round_start_i    (round_start_i),
      .decide_mapped_i  (decide_mapped),
      .decide_oor_i     (decide_oor),
      .decide_lead_i    (entry.lead),
      .decide_group_i   (read_q.group_select),
      .decide_round_i   (decide_round),
      .round_next_i     (read_q.round_next),
      .ctx_select_i     (read_q.ctx_select),
      .position_i       (entry.position),
      .final_round_i    (entry.point.final_round),
      .decide_normal_i  (decide_normal),
      .complete_i       (complete),
      .set_kind_i       (set_kind),
      .count_next_i     (count_next),
      .opening_i        (opening),
      .resync_i         (resync),
      .opens_i          (opens),
      .force_close_i    (force_close),
      .timeout_close_i  (timeout_close),
      .skip_pending_i   (skip_pending_q),
      .lookup_ctx_i     (lookup_ctx_q),
      .lookup_position_i(lookup_q.position),
      .read_arrived_o   (read_arrived),
      .expect_check_i   (expect_check_q),
      .expect_final_i   (expect_final_q),
      .base_o           (base_q),
      .window_base_o    (window_base_q),
      .next_o           (next_q),
      .timer_base_o     (timer_base_q),
      .timer_next_o     (timer_next_q),
      .held_count_o     (held_count),
      .newest_valid_o   (newest_valid_q),
      .newest_round_o   (newest_q),
      .oor_valid_o      (oor_valid_q),
      .oor_round_o      (oor_round_q),
      .slot_offset_o    (slot_offset_q),
      .handover_o       (handover),
      .free_o           (free),
      .skip_first_o     (skip_first),
      .closed_o         (closed_q),
      .kind_known_o     (kind_known_q),
      .kind_final_o     (kind_final_q),
      .count_o          (count_q),
      .base_count_o     (base_count),
      .base_mask_o      (base_mask),
      .base_final_o     (base_final)
  );

  // HANDOVER
  logic close_valid_q;
  zq_close_t close_q;
  row_t close_mask_q;
  zq_counter_inc_t handover_inc;

  zq_tagger_handover #(
      .Cfg(Cfg)
  ) u_handover (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (restart_i),
      .round_start_i (round_start_i),
      .handover_i    (handover),
      .resync_i      (resync),
      .base_i        (base_q),
      .slot_offset_i (slot_offset_q),
      .skip_first_i  (skip_first),
      .decide_round_i(decide_round),
      .base_count_i  (base_count),
      .base_mask_i   (base_mask),
      .base_final_i  (base_final),
      .expect_check_i(expect_check_q),
      .expect_final_i(expect_final_q),
      .generation_i  (generation),
      .skip_pending_o(skip_pending_q),
      .close_valid_o (close_valid_q),
      .close_o       (close_q),
      .close_mask_o  (close_mask_q),
      .counter_inc_o (handover_inc)
  );

  // RECORD OUTPUT
  logic rec_valid_q;
  zq_record_t rec_d;
  zq_record_t rec_q;

  always_comb begin
    rec_d.i = entry.point.i;
    rec_d.q = entry.point.q;
    rec_d.channel = entry.point.channel;
    rec_d.qubit = entry.qubit;
    rec_d.role = entry.role;
    rec_d.position = entry.position;
    rec_d.round = entry.point.round;
    rec_d.final_round = entry.point.final_round;
    rec_d.prepared = entry.point.prepared;
    rec_d.shot = entry.shot;
    rec_d.timestamp = entry.timestamp;
    rec_d.status = overrun ? ZqStOverrun : status;
    rec_d.bank = bank;
    rec_d.overrun = entry.overrun;
    rec_d.in_frame = decide_normal;
    rec_d.swap_late = swap_late;
    rec_d.generation = generation;
    rec_d.slot = entry.point.round[ZqSlotW-1:0] - slot_offset_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      rec_q <= rec_d;
    end
  end

  // COUNTERS AND TIME
  zq_time_counter #(
      .Width(ZqTimeW)
  ) u_time (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .count_o(time_q)
  );

  zq_counter_inc_t counter_inc_d;
  zq_counter_inc_t counter_inc_q;

  always_comb begin
    counter_inc_d = handover_inc;
    if (read_valid_q) begin
      counter_inc_d[ZqCntDuplicate] = zq_inc_t'(!overrun && (status == ZqStDuplicate));
      counter_inc_d[ZqCntLate] = zq_inc_t'(!overrun && (status == ZqStLate));
      counter_inc_d[ZqCntOutOfRange] = zq_inc_t'(!overrun && (status == ZqStOutOfRange));
      counter_inc_d[ZqCntUnmapped] = zq_inc_t'(status == ZqStUnmapped);
      counter_inc_d[ZqCntExtra] = zq_inc_t'(!overrun && (status == ZqStExtra));
      if (Cfg.build == ZqBuildAdc) begin
        counter_inc_d[ZqCntOverrun] = zq_inc_t'(overrun);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_inc_q <= '0;
      expect_check_q <= '0;
      expect_final_q <= '0;
      almost_check_q <= '1;
      almost_final_q <= '1;
      shot_q <= '0;
    end else begin
      counter_inc_q  <= counter_inc_d;
      expect_check_q <= check_count_i;
      expect_final_q <= check_count_i + data_count_i;
      almost_check_q <= check_count_i - count_t'(1);
      almost_final_q <= check_count_i + data_count_i - count_t'(1);
      if (restart_i) begin
        shot_q <= '0;
      end else if (lookup_valid_q) begin
        shot_q <= shot_q + ZqShotW'(1);
      end
    end
  end

  // OUTPUTS
  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;
  assign close_valid_o = close_valid_q;
  assign close_o = close_q;
  assign close_mask_o = MaskW'(close_mask_q);
  assign base_o = base_q;
  assign newest_valid_o = newest_valid_q || opening || resync;
  assign newest_round_o = (opening || resync) ? decide_round : newest_q;
  assign held_o = held_count != '0;
  assign busy_o = point_valid_i || lookup_valid_q || read_valid_q || skip_pending_q;
  assign bank_select_valid_o = read_valid_q && entry.mapped && !swap_late;
  assign bank_select_o = bank;
  assign resync_o = resync;
  assign resync_round_o = decide_round;
  assign counter_inc_o = counter_inc_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  logic rec_overrun;

  assign rec_overrun = rec_o.status == ZqStOverrun;

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      point_valid_i |-> ##ZqTaggerLatency rec_valid_o)
  else $error("zq_shot_tagger: point without its record");

  a_no_stray_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !point_valid_i |-> ##ZqTaggerLatency !rec_valid_o)
  else $error("zq_shot_tagger: record without a point");

  a_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && rec_o.in_frame |-> rec_o.status inside {ZqStNormal, ZqStOverrun})
  else
    $error("zq_shot_tagger: record with status %0d fills a frame position", $sampled(rec_o.status));

  a_status_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_o |-> !$isunknown(rec_o.status))
  else $error("zq_shot_tagger: record status unknown");

  if (Cfg.build == ZqBuildIq) begin : g_iq_checks
    a_no_overrun :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_o |-> !rec_overrun)
    else $error("zq_shot_tagger: OVERRUN record");
  end else begin : g_adc_checks
    // Generation of the records counted in each held round, compared with its round token.
    zq_gen_t round_gen_q[Held];
    logic token_known_q;
    zq_gen_t token_gen_q;

    for (genvar c = 0; c < Held; c++) begin : g_round_gen
      always_ff @(posedge clk_i) begin
        if (decide_normal && (ctx == ctx_t'(c))) begin
          round_gen_q[c] <= generation;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        token_known_q <= 1'b0;
        token_gen_q   <= '0;
      end else begin
        token_known_q <= handover && (base_count != '0);
        token_gen_q   <= round_gen_q[base_q[CtxW-1:0]];
      end
    end

    a_token_generation :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        close_valid_o && (close_o.kind == ZqCloseRound) && token_known_q |->
        close_o.generation == token_gen_q)
    else
      $error(
          "zq_shot_tagger: round %0d token of generation %0d, its records of %0d",
          $sampled(
              close_o.round
          ),
          $sampled(
              close_o.generation
          ),
          $sampled(
              token_gen_q
          )
      );

    a_round_generation :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        decide_normal && (count != '0) |-> round_gen_q[ctx] == generation)
    else
      $error("zq_shot_tagger: round %0d counts records of two generations", $sampled(decide_round));

    a_overrun_status :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rec_valid_o && rec_overrun |-> rec_o.overrun)
    else $error("zq_shot_tagger: OVERRUN record of an entry without the flag");

    a_resync_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni) resync |-> int'(round_diff(
        decide_round, base_q
    )) >= int'(Held))
    else $error("zq_shot_tagger: resynchronisation inside or behind the window");
  end

  a_normal_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_normal |-> in_range && !round_closed && !arrived)
  else $error("zq_shot_tagger: NORMAL record outside an open round");

  a_ctx_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_q |-> read_q.ctx_select == ctx_vec_t'(1) << ctx)
  else $error("zq_shot_tagger: context select and round disagree");

  a_read_round :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_q |-> read_round_q == decide_round)
  else $error("zq_shot_tagger: copy of the read round disagrees");

  a_restart_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_i |-> !point_valid_i && !lookup_valid_q && !read_valid_q && !held_o)
  else $error("zq_shot_tagger: restart while points or rounds are in flight");

  // Bank of each held round, taken from its first record.
  ctx_vec_t round_bank_known_q;
  ctx_vec_t round_bank_q;

  for (genvar c = 0; c < Held; c++) begin : g_bank_check
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        round_bank_known_q[c] <= 1'b0;
        round_bank_q[c] <= 1'b0;
      end else if (in_range && (ctx == ctx_t'(c))) begin
        round_bank_known_q[c] <= 1'b1;
        round_bank_q[c] <= bank;
      end else if (opens[c] || free[c]) begin
        round_bank_known_q[c] <= 1'b0;
      end
    end
  end

  a_bank_by_round :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      round_held && round_bank_known_q[ctx] |-> bank == round_bank_q[ctx])
  else $error("zq_shot_tagger: round %0d mixes parameter banks", $sampled(decide_round));

  // Bank of a record while a swap is pending: the bank left by the swap below R_swap, the other
  // one at or above it. The bank left is the active bank before the request.
  // In the ADC build a trigger accepted before the request keeps the bank left whatever its
  // round, and the tagger cannot see when a trigger was accepted. Each expander queue (window
  // or OVERRUN, per feedline) passes its triggers in acceptance order, so once an entry of a
  // queue takes the new bank, every later entry of that queue was accepted after the request.
  // Until then the bank left also passes at or above R_swap. zq_trig_select checks the bank of
  // every trigger accepted while the swap is pending.
  logic old_bank_q;
  zq_round_t swap_distance;
  logic swap_bank_kept;  // the entry's trigger can be older than the request
  logic swap_bank_wrong;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_bank_q <= 1'b0;
    end else if (!swap_pending_i) begin
      old_bank_q <= active_bank_i;
    end
  end

  if (Cfg.build == ZqBuildAdc) begin : g_swap_queues
    localparam int unsigned FeedlineW = $clog2(ZqFeedlines);
    logic [2*ZqFeedlines-1:0] after_request_q;  // new bank seen, per expander queue
    logic [FeedlineW:0] queue;

    assign queue = {entry.point.channel[ZqToneW+:FeedlineW], entry.overrun};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        after_request_q <= '0;
      end else if (!swap_pending_i) begin
        after_request_q <= '0;
      end else if (bank_select_valid_o && (bank != old_bank_q)) begin
        after_request_q[queue] <= 1'b1;
      end
    end

    assign swap_bank_kept = !after_request_q[queue];
  end else begin : g_swap_iq
    assign swap_bank_kept = 1'b0;
  end

  assign swap_distance = decide_round - r_swap_i;
  assign swap_bank_wrong = bank_select_valid_o && swap_pending_i &&
      bank != (swap_distance[ZqRoundW-1] ? old_bank_q : !old_bank_q) &&
      !(swap_bank_kept && bank == old_bank_q);

  a_swap_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !swap_bank_wrong)
  else
    $error(
        "zq_shot_tagger: round %0d reads bank %0d with R_swap %0d pending",
        $sampled(
            decide_round
        ),
        $sampled(
            bank
        ),
        $sampled(
            r_swap_i
        )
    );

  // Force-close: after an in-range entry no open round is Open or more rounds behind it.
  localparam logic signed [ZqRoundW-1:0] OpenSpan = ZqRoundW'(Open);

  logic forced_valid_q;
  zq_round_t forced_round_q;
  zq_round_t held_round;
  logic force_missed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forced_valid_q <= 1'b0;
      forced_round_q <= '0;
    end else begin
      forced_valid_q <= in_range;
      forced_round_q <= decide_round;
    end
  end

  always_comb begin
    force_missed = 1'b0;
    for (int unsigned i = 0; i < Held; i++) begin
      held_round = base_q + zq_round_t'(i);
      if ((span_t'(i) < held_count) && !closed_q[held_round[CtxW-1:0]] && (round_diff(
              forced_round_q, held_round
          ) >= OpenSpan)) begin
        force_missed = 1'b1;
      end
    end
  end

  a_force_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) forced_valid_q |-> !force_missed)
  else $error("zq_shot_tagger: round %0d or more behind an in-range entry left open", Open);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
