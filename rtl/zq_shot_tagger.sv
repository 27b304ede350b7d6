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
    input  zq_map_entry_t   [Cfg.channels-1:0] map_i,
    input  logic            [    ZqCountW-1:0] check_count_i,
    input  logic            [    ZqCountW-1:0] data_count_i,
    input  logic            [  ZqTimeoutW-1:0] timeout_i,
    input  zq_round_t                          round_start_i,
    input  logic                               restart_i,
    input  logic                               active_bank_i,
    input  logic                               swap_pending_i,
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
    output zq_counter_inc_t                    counter_inc_o
);

  localparam int unsigned Held = Cfg.held_rounds;
  localparam int unsigned Open = Cfg.open_rounds;
  localparam int unsigned Positions = Cfg.channels;
  localparam int unsigned CtxW = $clog2(Held);
  localparam int unsigned SpanW = CtxW + 1;
  localparam int unsigned PosIdxW = $clog2(Positions);
  localparam int unsigned ChanIdxW = $clog2(Cfg.channels);
  localparam int unsigned DeadlineW = ZqTimeoutW + 1;
  localparam int unsigned MaskW = 2 ** ZqPosW;
  localparam int unsigned DeadlineLowW = DeadlineW / 2;
  localparam int unsigned DeadlineUpperW = DeadlineW - DeadlineLowW;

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

  // Views of the window that the decide stage can meet, by what the previous entry did.
  localparam int unsigned BaseKept = 0;
  localparam int unsigned BaseAdvanced = 1;
  localparam int unsigned BaseResync = 2;
  localparam int unsigned BaseViews = 3;
  localparam int unsigned NextKept = 0;
  localparam int unsigned NextMoved = 1;
  localparam int unsigned NextViews = 2;

  typedef struct packed {
    zq_point_t           point;
    logic                mapped;
    zq_role_e            role;
    logic [ZqQubitW-1:0] qubit;
    logic [ZqPosW-1:0]   position;
    logic [ZqShotW-1:0]  shot;
    logic [ZqTimeW-1:0]  timestamp;
  } entry_t;

  typedef struct packed {
    logic     late;
    logic     out_of_range;
    ctx_vec_t force_close;
  } base_view_t;

  typedef struct packed {
    logic     opened;
    ctx_vec_t opens;
  } next_view_t;

  // Distances of the incoming round to the window, taken a stage ahead of the read stage.
  typedef struct packed {
    zq_round_t base;          // to base_q
    zq_round_t base_ahead;    // to base_q + 1
    zq_round_t base_ahead2;   // to base_q + 2
    zq_round_t decide;        // to the deciding round + 1
    zq_round_t decide_ahead;  // to the deciding round + 2
    zq_round_t next;          // to next_q
    zq_round_t last;          // to the round deciding next cycle, + 1
    logic      last_same;
    logic      chain_stored;
    logic      chain_last;
  } distance_t;

  typedef struct packed {
    entry_t                     entry;
    zq_round_t                  round_next;
    deadline_t                  deadline;
    logic                       arrived;
    base_view_t [BaseViews-1:0] base_view;
    next_view_t [NextViews-1:0] next_view;
    logic                       chain_stored;
    logic                       chain_last;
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

  // Distance is diff(round, h), and last_forced is the context of round - Open.
  function automatic base_view_t view_base(zq_round_t distance, ctx_t last_forced);
    base_view_t view;
    view.late = distance[ZqRoundW-1];
    view.out_of_range = !distance[ZqRoundW-1] && (distance[ZqRoundW-2:CtxW] != '0);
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

  function automatic logic one_step(zq_round_t distance);
    return (distance == '0) || (distance == zq_round_t'(1));
  endfunction

  // WINDOW AND CONTEXT STATE
  zq_round_t base_q;
  zq_round_t next_q;
  zq_round_t newest_q;
  logic newest_valid_q;
  ctx_vec_t closed_q;
  ctx_vec_t kind_known_q;
  ctx_vec_t kind_final_q;
  count_t count_q[Held];
  deadline_t deadline_q[Held];
  row_t mask_q[Held];

  logic init_q;
  logic resync_q;
  logic oor_valid_q;
  zq_round_t oor_round_q;
  logic skip_pending_q;
  zq_round_t skip_first_q;
  zq_round_t skip_last_q;
  count_t expect_check_q;
  count_t expect_final_q;
  count_t almost_check_q;  // counts one short of the expected ones
  count_t almost_final_q;
  logic [ZqTimeW-1:0] time_q;
  logic [ZqShotW-1:0] shot_q;
  slot_t slot_offset_q;

  span_t held_count;
  ctx_t base_ctx;
  ctx_vec_t held_vec;
  logic handover;
  ctx_vec_t free;

  assign held_count = span_t'(next_q - base_q);
  assign base_ctx   = base_q[CtxW-1:0];
  assign held_vec   = round_band(ctx_t'(next_q - zq_round_t'(1)), held_count);
  assign handover   = (held_count != '0) && closed_q[base_ctx] && !skip_pending_q;

  // A resync clears the rows a cycle late, and the read stage masks the stale row meanwhile.
  always_comb begin
    free = {Held{init_q || resync_q || restart_i}};
    if (handover) begin
      free[base_ctx] = 1'b1;
    end
  end

  // PIPELINE
  read_t read_q;
  logic read_valid_q;
  entry_t entry;
  zq_round_t decide_round;

  // Copies of the rounds in the pipeline and of the window base for the lookup stage's distances,
  // as the originals also index the context state and carry a heavy load.
  (* keep *) zq_round_t lookup_round_q;
  (* keep *) zq_round_t read_round_q;
  (* keep *) zq_round_t window_base_q;

  // Context of the lookup round, decoded a stage early for the arrival mask read, so that the
  // read stage does not decode it behind the heavily loaded round bits of lookup_q.
  (* keep *) ctx_vec_t lookup_ctx_q;

  // LOOKUP STAGE
  entry_t lookup_d;
  entry_t lookup_q;
  logic lookup_valid_q;
  zq_map_entry_t map_entry;
  logic channel_ok;
  logic map_unused;
  distance_t distance_d;
  distance_t distance_q;
  deadline_t lookup_deadline_q;
  zq_round_t point_round;
  logic oor_moves;

  if (Cfg.channels == (1 << ZqChannelW)) begin : g_all_channels
    assign map_entry  = map_i[point_i.channel];
    assign channel_ok = 1'b1;
  end else begin : g_some_channels
    assign map_entry  = map_i[point_i.channel[ChanIdxW-1:0]];
    assign channel_ok = point_i.channel[ZqChannelW-1:ChanIdxW] == '0;
  end

  assign map_unused = ^map_entry.reserved;

  always_comb begin
    lookup_d.point = point_i;
    lookup_d.mapped = map_entry.enable && channel_ok;
    lookup_d.role = map_entry.role;
    lookup_d.qubit = map_entry.qubit;
    lookup_d.position = map_entry.index;
    if (map_entry.role == ZqRoleData) begin
      lookup_d.position = map_entry.index + check_count_i[ZqPosW-1:0];
    end
    lookup_d.shot = '0;
    lookup_d.timestamp = time_q;
  end

  // Window as the read stage will see it, before the entry now deciding has acted on it. The
  // read stage picks the distance that matches what that entry did. A restart never meets a
  // point in flight (a_restart_idle), so it is left out here.
  assign point_round = point_i.round;
  assign oor_moves   = read_valid_q && entry.mapped;

  always_comb begin
    distance_d.base = point_round - window_base_q;
    distance_d.base_ahead = point_round + ~window_base_q;
    distance_d.base_ahead2 = point_round - window_base_q - zq_round_t'(2);
    distance_d.decide = point_round + ~read_round_q;
    distance_d.decide_ahead = point_round - read_round_q - zq_round_t'(2);
    distance_d.next = point_round - next_q;

    // the round deciding next cycle
    if (lookup_valid_q) begin
      distance_d.last = point_round + ~lookup_round_q;
      distance_d.last_same = point_round == lookup_round_q;
      distance_d.chain_last = one_step(point_round - lookup_round_q);
    end else begin
      distance_d.last = distance_d.decide;
      distance_d.last_same = point_round == read_round_q;
      distance_d.chain_last = one_step(point_round - read_round_q);
    end

    if (oor_moves) begin
      distance_d.chain_stored = one_step(point_round - read_round_q);
    end else begin
      distance_d.chain_stored = one_step(point_round - oor_round_q);
    end
  end

  // Deadline of the point. The add is split in two, with the upper half formed for both carries
  // out of the lower one, and both are kept, else synthesis joins them into one ripple chain.
  deadline_t timeout_wide;
  deadline_t lookup_deadline_d;
  logic [DeadlineLowW:0] deadline_low;
  (* keep *) logic [DeadlineUpperW-1:0] deadline_upper, deadline_upper_carry;

  assign timeout_wide = deadline_t'(timeout_i);
  assign deadline_low = {1'b0, time_q[DeadlineLowW-1:0]} + {1'b0, timeout_wide[DeadlineLowW-1:0]} +
      (DeadlineLowW + 1)'(1);
  assign deadline_upper = time_q[DeadlineW-1:DeadlineLowW] + timeout_wide[DeadlineW-1:DeadlineLowW];
  assign deadline_upper_carry = time_q[DeadlineW-1:DeadlineLowW] +
      timeout_wide[DeadlineW-1:DeadlineLowW] + DeadlineUpperW'(1);
  assign lookup_deadline_d = {
    deadline_low[DeadlineLowW] ? deadline_upper_carry : deadline_upper,
    deadline_low[DeadlineLowW-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= point_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (point_valid_i) begin
      lookup_q <= lookup_d;
      lookup_round_q <= point_round;
      lookup_ctx_q <= ctx_vec_t'(1) << point_round[CtxW-1:0];
      lookup_deadline_q <= lookup_deadline_d;
      distance_q <= distance_d;
    end
  end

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
    read_arrived = 1'b0;
    for (int unsigned c = 0; c < Held; c++) begin
      read_arrived |= lookup_ctx_q[c] && !free[c] && mask_q[c][lookup_q.position[PosIdxW-1:0]];
    end
  end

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

    read_d.base_view[BaseKept] = view_base(base_distance, read_forced_ctx);
    read_d.base_view[BaseAdvanced] = view_base(base_ahead_distance, read_forced_ctx);
    read_d.base_view[BaseResync] = view_base(distance_q.last, read_forced_ctx);
    read_d.next_view[NextKept] = view_next(next_distance, read_ctx);
    read_d.next_view[NextMoved] = view_next(distance_q.last, read_ctx);

    read_d.chain_stored = distance_q.chain_stored;
    read_d.chain_last = distance_q.chain_last;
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
    end else if (base_view.late) begin
      status = ZqStLate;
    end else if (base_view.out_of_range) begin
      status = ZqStOutOfRange;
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

    if (last_mapped_q) begin
      chain = last_oor_q && !last_resync_q && read_q.chain_last;
    end else begin
      chain = oor_valid_q && read_q.chain_stored;
    end
    resync = read_valid_q && entry.mapped && base_view.out_of_range && chain;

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
    end else begin
      last_resync_q <= resync;
      last_handover_q <= handover;
      last_open_q <= opening || resync;
      last_mapped_q <= read_valid_q && entry.mapped;
      last_oor_q <= read_valid_q && (status == ZqStOutOfRange);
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

  // Copies of the window ends, apart from the heavy load of the round state.
  (* keep *) span_t timer_base_q;
  (* keep *) span_t timer_next_q;

  assign timer_held_count = timer_next_q - timer_base_q;
  assign timer_base_ctx   = timer_base_q[CtxW-1:0];
  assign timer_from_base  = from_context(timer_base_ctx);
  assign timer_from_next  = from_context(timer_next_q[CtxW-1:0]);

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

  // WINDOW UPDATE
  zq_round_t base_d;
  zq_round_t skip_first;
  slot_t slot_offset_d;

  assign skip_first = handover ? base_q + zq_round_t'(1) : base_q;

  // Rounds abandoned by a resync leave their slots to the new rounds: their records are
  // tagged before the resync, so they reach the round buffer ahead of every record of the
  // new rounds, and the new rounds' masks hide what they wrote.
  always_comb begin
    if (restart_i) begin
      slot_offset_d = round_start_i[ZqSlotW-1:0];
    end else if (resync) begin
      slot_offset_d = slot_offset_q + read_q.round_next[ZqSlotW-1:0] - skip_first[ZqSlotW-1:0];
    end else begin
      slot_offset_d = slot_offset_q;
    end
  end

  always_comb begin
    if (restart_i) begin
      base_d = round_start_i;
    end else if (resync) begin
      base_d = read_q.round_next;
    end else if (handover) begin
      base_d = base_q + zq_round_t'(1);
    end else begin
      base_d = base_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      window_base_q <= '0;
      timer_base_q <= '0;
      next_q <= '0;
      timer_next_q <= '0;
      newest_q <= '0;
      newest_valid_q <= 1'b0;
      init_q <= 1'b1;
      resync_q <= 1'b0;
      oor_valid_q <= 1'b0;
      oor_round_q <= '0;
      slot_offset_q <= '0;
    end else begin
      init_q <= 1'b0;
      resync_q <= resync;
      base_q <= base_d;
      window_base_q <= base_d;
      timer_base_q <= base_d[SpanW-1:0];
      slot_offset_q <= slot_offset_d;
      if (restart_i) begin
        next_q <= round_start_i;
        timer_next_q <= round_start_i[SpanW-1:0];
        newest_valid_q <= 1'b0;
        oor_valid_q <= 1'b0;
      end else begin
        if (resync || opening) begin
          next_q <= read_q.round_next;
          timer_next_q <= read_q.round_next[SpanW-1:0];
          newest_q <= decide_round;
          newest_valid_q <= 1'b1;
        end
        if (read_valid_q && entry.mapped) begin
          oor_valid_q <= (status == ZqStOutOfRange) && !resync;
          oor_round_q <= decide_round;
        end
      end
    end
  end

  // CONTEXT UPDATE
  for (genvar c = 0; c < Held; c++) begin : g_ctx
    logic mark;

    assign mark = decide_normal && read_q.ctx_select[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        closed_q[c] <= 1'b0;
        kind_known_q[c] <= 1'b0;
        kind_final_q[c] <= 1'b0;
        count_q[c] <= '0;
      end else begin
        if (opens[c]) begin
          closed_q[c] <= force_close[c] || (mark && complete);
        end else if (free[c]) begin
          closed_q[c] <= 1'b0;
        end else if (force_close[c] || timeout_close[c] || (mark && complete)) begin
          closed_q[c] <= 1'b1;
        end

        if (set_kind && read_q.ctx_select[c]) begin
          kind_known_q[c] <= 1'b1;
          kind_final_q[c] <= entry.point.final_round;
        end else if (opens[c] || free[c]) begin
          kind_known_q[c] <= 1'b0;
          kind_final_q[c] <= 1'b0;
        end

        if (mark) begin
          count_q[c] <= count_next;
        end else if (opens[c] || free[c]) begin
          count_q[c] <= '0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (opens[c]) begin
        deadline_q[c] <= read_q.deadline;
      end
    end

    // Arrival masks are not reset. The first cycle after reset clears them through init_q.
    always_ff @(posedge clk_i) begin
      for (int unsigned p = 0; p < Positions; p++) begin
        if (mark && (entry.position[PosIdxW-1:0] == PosIdxW'(p))) begin
          mask_q[c][p] <= 1'b1;
        end else if (free[c]) begin
          mask_q[c][p] <= 1'b0;
        end
      end
    end
  end

  // HANDOVER
  logic close_valid_q;
  zq_close_t close_q;
  row_t close_mask_q;
  count_t handover_expected;
  logic base_final;
  slot_t base_slot;

  // A skip token carries the slot of the first round after its range.
  assign base_slot = base_q[ZqSlotW-1:0] - slot_offset_q;

  assign base_final = kind_known_q[base_ctx] && kind_final_q[base_ctx];
  assign handover_expected = base_final ? expect_final_q : expect_check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_valid_q  <= 1'b0;
      skip_pending_q <= 1'b0;
    end else begin
      close_valid_q  <= (handover || skip_pending_q) && !restart_i;
      skip_pending_q <= resync && !restart_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resync) begin
      skip_first_q <= skip_first;
      skip_last_q  <= decide_round;
    end
    close_q.slot <= base_slot;
    if (handover) begin
      close_q.kind <= ZqCloseRound;
      close_q.round <= base_q;
      close_q.last <= base_q;
      close_q.final_round <= base_final;
      close_q.arrived <= count_q[base_ctx];
      close_mask_q <= mask_q[base_ctx];
    end else begin
      close_q.kind <= ZqCloseSkip;
      close_q.round <= skip_first_q;
      close_q.last <= skip_last_q;
      close_q.final_round <= 1'b0;
      close_q.arrived <= '0;
      close_mask_q <= '0;
    end
  end

  // RECORD OUTPUT
  logic rec_valid_q;
  zq_record_t rec_d;
  zq_record_t rec_q;
  logic bank;

  assign bank = bank_for_round(active_bank_i, swap_pending_i, r_swap_i, decide_round);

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
    rec_d.status = status;
    rec_d.bank = bank;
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
    counter_inc_d = '0;
    if (read_valid_q) begin
      counter_inc_d[ZqCntDuplicate] = zq_inc_t'(status == ZqStDuplicate);
      counter_inc_d[ZqCntLate] = zq_inc_t'(status == ZqStLate);
      counter_inc_d[ZqCntOutOfRange] = zq_inc_t'(status == ZqStOutOfRange);
      counter_inc_d[ZqCntUnmapped] = zq_inc_t'(status == ZqStUnmapped);
      counter_inc_d[ZqCntExtra] = zq_inc_t'(status == ZqStExtra);
    end
    if (handover) begin
      counter_inc_d[ZqCntTimeout] = zq_inc_t'(count_t'(handover_expected - count_q[base_ctx]));
    end
    if (skip_pending_q) begin
      counter_inc_d[ZqCntResync] = zq_inc_t'(1);
      counter_inc_d[ZqCntSkippedRounds] = zq_inc_t'(skip_last_q - skip_first_q + zq_round_t'(1));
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
  assign bank_select_valid_o = read_valid_q && entry.mapped;
  assign bank_select_o = bank;
  assign counter_inc_o = counter_inc_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  logic close_round;
  logic handover_plain;
  logic rec_overrun;

  assign close_round = close_valid_q && (close_q.kind == ZqCloseRound);
  assign handover_plain = handover && !restart_i && !resync;
  assign rec_overrun = rec_o.status == ZqStOverrun;

  // Slot expected for the next token: one past a round, or the slot a skip names.
  slot_t slot_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_expected_q <= '0;
    end else if (restart_i) begin
      slot_expected_q <= '0;
    end else if (close_valid_q) begin
      slot_expected_q <= close_q.slot + slot_t'(close_round);
    end
  end

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      point_valid_i |-> ##ZqTaggerLatency rec_valid_o)
  else $error("zq_shot_tagger: point without its record");

  a_no_stray_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !point_valid_i |-> ##ZqTaggerLatency !rec_valid_o)
  else $error("zq_shot_tagger: record without a point");

  a_status_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_o |-> !$isunknown(rec_o.status))
  else $error("zq_shot_tagger: record status unknown");

  a_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_o |-> !rec_overrun)
  else $error("zq_shot_tagger: OVERRUN record");

  a_normal_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_normal |-> in_range && !round_closed && !arrived)
  else $error("zq_shot_tagger: NORMAL record outside an open round");

  a_ctx_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_q |-> read_q.ctx_select == ctx_vec_t'(1) << ctx)
  else $error("zq_shot_tagger: context select and round disagree");

  a_timer_base :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timer_base_q == base_q[SpanW-1:0] && timer_next_q == next_q[SpanW-1:0])
  else $error("zq_shot_tagger: timer copies of the window ends disagree");

  a_round_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_base_q == base_q && (!lookup_valid_q || lookup_round_q == lookup_q.point.round) &&
      (!read_valid_q || read_round_q == decide_round))
  else $error("zq_shot_tagger: copies of the pipeline rounds or window base disagree");

  a_lookup_ctx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_valid_q |-> lookup_ctx_q == ctx_vec_t'(1) << lookup_q.point.round[CtxW-1:0])
  else $error("zq_shot_tagger: decoded lookup context and round disagree");

  a_split_deadline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_deadline_d == time_q[DeadlineW-1:0] + deadline_t'(timeout_i) + deadline_t'(1))
  else $error("zq_shot_tagger: split deadline disagrees with the whole sum");

  a_timer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timer_held == held_vec)
  else $error("zq_shot_tagger: timer and window disagree on the held rounds");

  a_held_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_count <= span_t'(Held))
  else $error("zq_shot_tagger: more than %0d rounds held", Held);

  a_open_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(held_vec & ~closed_q) <= Open)
  else $error("zq_shot_tagger: more than %0d rounds open", Open);

  a_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (opens & held_vec) == '0)
  else $error("zq_shot_tagger: a round opened on a held context");

  a_timeout_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (timeout_close & ~held_vec & ~free) == '0)
  else $error("zq_shot_tagger: timeout of a round not held");

  a_force_close_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (force_close & ~(held_vec | opens)) == '0)
  else $error("zq_shot_tagger: force-close outside the held rounds");

  a_newest_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      newest_valid_q |-> next_q == newest_q + zq_round_t'(1))
  else $error("zq_shot_tagger: newest round and next round disagree");

  a_base_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !restart_i && !resync |-> base_d - base_q <= zq_round_t'(1))
  else $error("zq_shot_tagger: window base moved backwards or jumped");

  a_handover_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handover_plain |=> close_round && (close_o.round + zq_round_t'(1) == base_q))
  else $error("zq_shot_tagger: handover out of round order");

  a_skip_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(handover && skip_pending_q))
  else $error("zq_shot_tagger: handover and skip in one cycle");

  a_mask_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_round |-> $countones(
      close_mask_o
  ) == int'(close_o.arrived))
  else $error("zq_shot_tagger: arrival mask and count disagree");

  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_valid_q |-> close_q.slot == slot_expected_q)
  else
    $error(
        "zq_shot_tagger: slot %0d, expected %0d", $sampled(close_q.slot), $sampled(slot_expected_q)
    );

  a_restart_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_i |-> !point_valid_i && !lookup_valid_q && !read_valid_q && !held_o)
  else $error("zq_shot_tagger: restart while points or rounds are in flight");

  // Next round a token must start at: handovers and skips cover the rounds without a gap, and the
  // window base sits there whenever no token is on its way.
  zq_round_t token_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_next_q <= '0;
    end else if (restart_i) begin
      token_next_q <= round_start_i;
    end else if (close_valid_q) begin
      token_next_q <= close_q.last + zq_round_t'(1);
    end
  end

  a_token_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_valid_q |-> close_q.round == token_next_q && (close_q.kind == ZqCloseSkip ||
      close_q.last == close_q.round))
  else $error("zq_shot_tagger: handover or skip leaves a gap in the rounds");

  a_base_tokens :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !close_valid_q && !skip_pending_q |-> base_q == token_next_q)
  else $error("zq_shot_tagger: window base moved without a handover or skip");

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

  // Timer: an entry accepted TIMEOUT + 24 cycles after the opening one decides TimerLate cycles
  // past the deadline, so no round may still be open then.
  localparam int unsigned TimerLate = 25;

  logic timer_overdue;
  deadline_t overdue_slack;

  always_comb begin
    timer_overdue = 1'b0;
    for (int unsigned c = 0; c < Held; c++) begin
      overdue_slack = time_q[DeadlineW-1:0] - deadline_q[c];
      if (held_vec[c] && !closed_q[c] && !overdue_slack[DeadlineW-1] &&
          (overdue_slack > deadline_t'(TimerLate))) begin
        timer_overdue = 1'b1;
      end
    end
  end

  a_timer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !timer_overdue)
  else $error("zq_shot_tagger: a round stayed open more than TIMEOUT + 24 cycles");

  // Arrivals: an open round has fewer than its expected set, a closed one no more.
  count_t expected;
  logic   count_over;

  always_comb begin
    count_over = 1'b0;
    for (int unsigned c = 0; c < Held; c++) begin
      expected = kind_final_q[c] ? expect_final_q : expect_check_q;
      if (held_vec[c] && !kind_known_q[c] && (count_q[c] != '0)) begin
        count_over = 1'b1;
      end
      if (held_vec[c] && kind_known_q[c] &&
          ((count_q[c] > expected) || (!closed_q[c] && (count_q[c] == expected)))) begin
        count_over = 1'b1;
      end
    end
  end

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !count_over)
  else $error("zq_shot_tagger: arrival count outside the expected set of its round");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
