// Reference model, stimulus and frame checker of the assembler unit testbench.
package tb_zq_assembler_pkg;

  import zq_pkg::*;

  // BIT-EXACT REFERENCE MODEL
  import "DPI-C" function int zqm_boxplus(
    input int a,
    input int b
  );
  import "DPI-C" function int zqm_detector_entry(
    input int cur_value,
    input int cur_erased,
    input int cur_leak,
    input int prev_value,
    input int prev_erased
  );
  import "DPI-C" function int zqm_measurement_entry(
    input int value,
    input int erased,
    input int leak
  );
  import "DPI-C" function int unsigned zqm_frame_header(
    input int kind,
    input int count,
    input int round
  );
  import "DPI-C" function longint unsigned zqm_gap_beat(
    input int first,
    input int last,
    input longint rounds
  );

  localparam int unsigned Positions = 256;
  localparam int unsigned OpenMax = 16;

  // TESTBENCH BOXPLUS
  // Written from the formula on its own, to cross-check the model's boxplus.
  int t_ref[0:255];

  function automatic int t_formula(int x);
    real v;
    if (x > 254) return 0;
    v = 8.0 * $ln(1.0 + $exp(-real'(x) / 8.0)) + 0.5;
    return int'($floor(v));
  endfunction

  function automatic int abs_int(int x);
    return x < 0 ? -x : x;
  endfunction

  // T is 0 past 254, which only -128 can reach.
  function automatic int t_lookup(int x);
    return t_ref[abs_int(x)>255?255 : abs_int(x)];
  endfunction

  function automatic int boxplus_sv(int a, int b);
    int m, v;
    m = abs_int(a) < abs_int(b) ? abs_int(a) : abs_int(b);
    v = (((a < 0) != (b < 0)) ? -m : m) + t_lookup(a + b) - t_lookup(a - b);
    if (v > 127) v = 127;
    if (v < -127) v = -127;
    return v;
  endfunction

  function automatic void init_reference();
    for (int x = 0; x < 256; x++) t_ref[x] = t_formula(x);
  endfunction

  // PHASE SETTINGS
  typedef struct {
    int rounds;
    int check_count;
    int data_count;
    int depth;
    int start;
    int final_pct;
    int miss_pct;
    int leak_pct;
    int overrun_pct;
    int window;
    int idle_pct;
    int skip_pct;
    int skip_max;
    int junk_pct;
    int discard_pct;
    int lag_every;
    int tready_mode;   // 0 always, 1 random, 2 bursts, 3 never
    int tready_pct;
    bit no_drops;
    bit drain;
    int reset_after;
    int resync_jump;   // directed resync behind a stalled decoder when nonzero
    int resync_old;
    int resync_fresh;
    int far_jump;      // directed resync of nearly 2^15 rounds, handed over in full, when nonzero
    int long_skips;    // directed run of skipped ranges behind a full output when nonzero
    int long_jump;     // rounds in each of them
    int exact_fit;     // directed exact fit when nonzero: 1 detector frame, 2 final frame
    bit fit_gap;
    int span_case;     // directed span of 2^16 rounds or more when nonzero, see generate_span
    bit resync_chain;  // directed run of three resyncs, see generate_resync_chain
    int wrap_case;     // directed skips adding up to 2^16 rounds, see generate_resync_wrap
  } phase_t;

  function automatic phase_t phase_default();
    phase_t p;
    p.rounds = 100;
    p.check_count = 8;
    p.data_count = 0;
    p.depth = 16;
    p.start = 0;
    p.final_pct = 0;
    p.miss_pct = 10;
    p.leak_pct = 5;
    p.overrun_pct = 3;
    p.window = 1;
    p.idle_pct = 0;
    p.skip_pct = 0;
    p.skip_max = 40;
    p.junk_pct = 0;
    p.discard_pct = 0;
    p.lag_every = 0;
    p.tready_mode = 0;
    p.tready_pct = 100;
    p.no_drops = 1'b1;
    p.drain = 1'b1;
    p.reset_after = 0;
    p.resync_jump = 0;
    p.resync_old = 0;
    p.resync_fresh = 0;
    p.far_jump = 0;
    p.long_skips = 0;
    p.long_jump = 0;
    p.exact_fit = 0;
    p.fit_gap = 1'b0;
    p.span_case = 0;
    p.resync_chain = 1'b0;
    p.wrap_case = 0;
    return p;
  endfunction

  // MODEL STATE
  // Rounds are keyed by generation and round number, so a restart or reset can reuse numbers.
  int gen = 0;
  int round_kind[longint];  // 0 detector, 1 final, 2 skipped
  bit [9:0] measure[longint];  // {leak, erased, value} of an arrived position
  int gen_check[int];
  int gen_data[int];

  function automatic longint round_key(int g, int r);
    return (longint'(g) << 16) | longint'(r & 16'hFFFF);
  endfunction

  function automatic longint position_key(int g, int r, int p);
    return (round_key(g, r) << 9) | longint'(p);
  endfunction

  int want_discards = 0;

  // SKIPPED RANGES
  // Kept in handover order, so a gap frame is counted by whole ranges even when round numbers
  // wrap inside it.
  int skip_gen[$];
  int skip_first[$];
  int skip_size[$];

  function automatic void note_skip(int first, int last);
    skip_gen.push_back(gen);
    skip_first.push_back(first & 16'hFFFF);
    skip_size.push_back(((last - first) & 16'hFFFF) + 1);
  endfunction

  // SLOT NUMBERING
  // Consecutive rounds take consecutive slots. A skipped range takes none, and records of its
  // abandoned rounds use the slots that the rounds after it will take.
  localparam int unsigned Slots = 128;
  int next_slot = 0;

  function automatic int slot_after(int slot, int count);
    return (slot + count) % Slots;
  endfunction

  // Event at which the decoder becomes ready in the directed resync case, 0 when unused.
  int ready_at = 0;

  // STIMULUS IN TAGGER TIME
  typedef struct packed {
    logic valid;
    zq_result_t res;
  } rec_ev_t;

  typedef struct packed {
    logic valid;
    zq_close_t token;
    logic [Positions-1:0] mask;
  } close_ev_t;

  rec_ev_t rec_ev[$];
  close_ev_t close_ev[$];

  // Open groups: a round, or a skipped range with records of abandoned rounds.
  int g_round[OpenMax];
  int g_kind[OpenMax];
  int g_last[OpenMax];
  int g_slot[OpenMax];
  bit g_lag[OpenMax];
  int g_todo[OpenMax][$];  // position | arrives << 9, or abandoned round offset << 16 | position
  logic [Positions-1:0] g_mask[OpenMax];
  int open_order[$];
  int free_groups[$];

  function automatic zq_result_t make_result(int r, int slot, int p, zq_status_e status, int llr,
                                             bit leak, bit erasure);
    zq_result_t res;
    res = '0;
    res.rec.slot = ZqSlotW'(slot);
    res.rec.i = zq_sample_t'($urandom);
    res.rec.q = zq_sample_t'($urandom);
    res.rec.channel = ZqChannelW'($urandom);
    res.rec.qubit = ZqQubitW'($urandom);
    res.rec.position = ZqPosW'(p);
    res.rec.round = zq_round_t'(r);
    res.rec.shot = $urandom;
    res.rec.timestamp = {$urandom, $urandom};
    res.rec.status = status;
    res.llr = zq_llr_t'(llr);
    res.hard = llr < 0;
    res.leak = leak;
    res.erasure = erasure;
    return res;
  endfunction

  function automatic void push_record(zq_result_t res);
    rec_ev.push_back('{1'b1, res});
  endfunction

  function automatic int random_llr();
    case ($urandom_range(
        9
    ))
      0: return 127;
      1: return -127;
      2: return 0;
      3: return $urandom_range(8) - 4;
      default: return int'($urandom_range(254)) - 127;
    endcase
  endfunction

  // Opens the next group at round r; returns the round after it.
  function automatic int open_group(phase_t ph, int r, int index);
    int s, n;
    s = free_groups.pop_front();
    g_round[s] = r;
    g_mask[s] = '0;
    g_todo[s].delete();
    g_lag[s]  = (ph.lag_every > 0) && (index % ph.lag_every == ph.lag_every - 1);
    g_slot[s] = next_slot;
    open_order.push_back(s);
    if ($urandom_range(99) < ph.skip_pct) begin
      int len;
      len = 1 + $urandom_range(ph.skip_max - 1);
      g_kind[s] = 2;
      g_last[s] = r + len - 1;
      note_skip(r, r + len - 1);
      for (int i = 0; i < len; i++) round_kind[round_key(gen, r+i)] = 2;
      for (int i = $urandom_range(3); i > 0; i--) begin
        g_todo[s].push_back(($urandom_range(len > 3 ? 2 : len - 1) << 16) | $urandom_range(
                            ph.check_count - 1));
      end
      return r + len;
    end
    g_kind[s] = ($urandom_range(99) < ph.final_pct) ? 1 : 0;
    g_last[s] = r;
    round_kind[round_key(gen, r)] = g_kind[s];
    next_slot = slot_after(next_slot, 1);
    n = ph.check_count + (g_kind[s] == 1 ? ph.data_count : 0);
    for (int p = 0; p < n; p++) begin
      bit arrives;
      arrives = $urandom_range(99) >= (g_lag[s] ? 30 : ph.miss_pct);
      g_todo[s].push_back(p | (int'(arrives) << 9));
    end
    return r + 1;
  endfunction

  // Emits one position of group s; returns whether a record was sent.
  function automatic bit emit_position(phase_t ph, int s);
    int pick, item;
    pick = $urandom_range(g_todo[s].size() - 1);
    item = g_todo[s][pick];
    g_todo[s].delete(pick);
    if (g_kind[s] == 2) begin
      int offset, slot;
      offset = item >> 16;
      slot   = slot_after(g_slot[s], offset);
      push_record(make_result(
                  g_round[s] + offset, slot, item & 255, ZqStNormal, random_llr(), 1'b0, 1'b0));
      return 1'b1;
    end
    if (item >> 9) begin
      int p, llr;
      bit leak, overrun;
      p = item & 511;
      overrun = $urandom_range(99) < ph.overrun_pct;
      leak = !overrun && $urandom_range(99) < ph.leak_pct;
      llr = overrun ? 0 : random_llr();
      g_mask[s][p] = 1'b1;
      measure[position_key(gen, g_round[s], p)] = {leak, overrun | leak,
                                                   (overrun | leak) ? 8'd0 : 8'(llr)};
      push_record(make_result(
                  g_round[s], g_slot[s], p, overrun ? ZqStOverrun : ZqStNormal, llr, leak, overrun
                  ));
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Discarded records name rounds before the phase start: those are passed for sure, while
  // skip tokens queued behind a stalled round can hold back recent ones. Their slots are
  // random, since they are never written.
  function automatic void extra_record(phase_t ph, int newest);
    zq_status_e junk[5] = '{ZqStDuplicate, ZqStLate, ZqStOutOfRange, ZqStUnmapped, ZqStExtra};
    zq_status_e status;
    int round_number, slot, position;
    slot = $urandom_range(Slots - 1);
    position = $urandom_range(255);
    if ($urandom_range(99) < ph.discard_pct) begin
      round_number = ph.start - 1 - $urandom_range(50);
      status = $urandom_range(1) ? ZqStNormal : ZqStOverrun;
      push_record(make_result(round_number, slot, position, status, random_llr(), 1'b0, 1'b0));
      want_discards++;
    end else if ($urandom_range(99) < ph.junk_pct) begin
      round_number = newest - 20 + $urandom_range(40);
      status = junk[$urandom_range(4)];
      push_record(
          make_result(
          round_number, slot, position, status, random_llr(), 1'($urandom), status == ZqStUnmapped
          ));
    end else begin
      rec_ev.push_back('0);
    end
  endfunction

  function automatic bit lag_holds(int s, phase_t ph, int made);
    if (!g_lag[s]) return 1'b0;
    foreach (open_order[i]) begin
      if (i > 0 && g_todo[open_order[i]].size() != 0) return 1'b1;
    end
    return open_order.size() < ph.window && made < ph.rounds;
  endfunction

  // Builds the tagger-time events of one phase; returns the round after the last group.
  function automatic int generate_phase(phase_t ph);
    int r, made;
    r = ph.start;
    made = 0;
    rec_ev.delete();
    close_ev.delete();
    open_order.delete();
    free_groups.delete();
    for (int s = 0; s < OpenMax; s++) free_groups.push_back(s);
    gen_check[gen] = ph.check_count;
    gen_data[gen] = ph.data_count;
    next_slot = 0;
    ready_at = 0;
    while (made < ph.rounds || open_order.size() != 0) begin
      int busy_groups[$];
      bit sent;
      close_ev_t ce;
      busy_groups.delete();
      // A skipped range is handed over before any later round opens.
      while (open_order.size() < ph.window && made < ph.rounds && !(open_order.size() != 0 &&
                                                                    g_kind[open_order[$]] == 2)) begin
        r = open_group(ph, r, made);
        made++;
      end
      sent = 1'b0;
      foreach (open_order[i]) begin
        if (g_todo[open_order[i]].size() != 0) busy_groups.push_back(open_order[i]);
      end
      if (busy_groups.size() != 0 && $urandom_range(99) >= ph.idle_pct) begin
        sent = emit_position(ph, busy_groups[$urandom_range(busy_groups.size()-1)]);
      end
      if (!sent) extra_record(ph, r);
      ce = '0;
      if (open_order.size() != 0) begin
        int s;
        s = open_order[0];
        if (g_todo[s].size() == 0 && !lag_holds(s, ph, made)) begin
          ce.valid = 1'b1;
          ce.token.kind = (g_kind[s] == 2) ? ZqCloseSkip : ZqCloseRound;
          ce.token.slot = ZqSlotW'(g_slot[s]);
          ce.token.round = zq_round_t'(g_round[s]);
          ce.token.last = (g_kind[s] == 2) ? zq_round_t'(g_last[s]) : zq_round_t'($urandom);
          ce.token.final_round = g_kind[s] == 1;
          ce.token.arrived = ZqCountW'($countones(g_mask[s]));
          ce.mask = g_mask[s];
          void'(open_order.pop_front());
          free_groups.push_back(s);
        end
      end
      close_ev.push_back(ce);
    end
    return r;
  endfunction

  function automatic void push_idle(int cycles);
    repeat (cycles) begin
      rec_ev.push_back('0);
      close_ev.push_back('0);
    end
  endfunction

  // Token of a handover or a skip, generation 0
  function automatic close_ev_t make_token(zq_close_kind_e kind, int slot, int first, int last,
                                           bit final_round, logic [Positions-1:0] mask);
    close_ev_t ce;
    ce = '0;
    ce.valid = 1'b1;
    ce.token.kind = kind;
    ce.token.slot = ZqSlotW'(slot);
    ce.token.round = zq_round_t'(first);
    ce.token.last = zq_round_t'(last);
    ce.token.final_round = final_round;
    ce.token.arrived = ZqCountW'($countones(mask));
    ce.mask = mask;
    return ce;
  endfunction

  function automatic void push_token(zq_close_kind_e kind, int slot, int first, int last,
                                     bit final_round, logic [Positions-1:0] mask);
    rec_ev.push_back('0);
    close_ev.push_back(make_token(kind, slot, first, last, final_round, mask));
  endfunction

  // Sends the records of one round in a random order; returns its arrival mask.
  function automatic logic [Positions-1:0] push_round(phase_t ph, int r, int slot, int kind);
    int order[$];
    logic [Positions-1:0] mask;
    mask = '0;
    round_kind[round_key(gen, r)] = kind;
    for (int p = 0; p < ph.check_count + (kind == 1 ? ph.data_count : 0); p++) begin
      if ($urandom_range(99) >= ph.miss_pct) order.push_back(p);
    end
    order.shuffle();
    foreach (order[i]) begin
      int llr;
      bit leak;
      leak = $urandom_range(99) < ph.leak_pct;
      llr = random_llr();
      mask[order[i]] = 1'b1;
      measure[position_key(gen, r, order[i])] = {leak, leak, leak ? 8'd0 : 8'(llr)};
      push_record(make_result(r, slot, order[i], ZqStNormal, llr, leak, 1'b0));
      close_ev.push_back('0);
    end
    return mask;
  endfunction

  // Empty event lists for a new phase, whose rounds take its check and data counts
  function automatic void start_events(phase_t ph);
    rec_ev.delete();
    close_ev.delete();
    gen_check[gen] = ph.check_count;
    gen_data[gen] = ph.data_count;
  endfunction

  // Directed resynchronisation behind a stalled decoder. Old rounds are handed over while the
  // output is stalled, then a resync skips resync_jump rounds (records of three abandoned
  // rounds still arrive), then the records of resync_fresh rounds reach their slots while the
  // old rounds wait. The decoder becomes ready only after that, and the fresh rounds are
  // handed over last, about one per frame time so that depth 16 drops none. By round number
  // modulo 128 the fresh rounds would share slots with the old ones.
  function automatic int generate_resync(phase_t ph);
    int r, slot, kind;
    int fresh_first, fresh_slot;
    logic [Positions-1:0] masks[$];
    int kinds[$];
    start_events(ph);
    r = ph.start;
    slot = 0;
    for (int i = 0; i < ph.resync_old; i++) begin
      logic [Positions-1:0] mask;
      kind = $urandom_range(99) < ph.final_pct ? 1 : 0;
      mask = push_round(ph, r, slot, kind);
      push_token(ZqCloseRound, slot, r, r, kind == 1, mask);
      r++;
      slot = slot_after(slot, 1);
    end
    for (int i = 0; i < ph.resync_jump; i++) round_kind[round_key(gen, r+i)] = 2;
    for (int i = 0; i < 3; i++) begin
      int position;
      position = $urandom_range(ph.check_count - 1);
      push_record(make_result(
                  r + i, slot_after(slot, i), position, ZqStNormal, random_llr(), 1'b0, 1'b0));
      close_ev.push_back('0);
    end
    push_token(ZqCloseSkip, slot, r, r + ph.resync_jump - 1, 1'b0, '0);
    note_skip(r, r + ph.resync_jump - 1);
    r += ph.resync_jump;
    fresh_first = r;
    fresh_slot  = slot;
    for (int i = 0; i < ph.resync_fresh; i++) begin
      kind = $urandom_range(99) < ph.final_pct ? 1 : 0;
      kinds.push_back(kind);
      masks.push_back(push_round(ph, r, slot, kind));
      r++;
      slot = slot_after(slot, 1);
    end
    push_idle(ZqLaneLatency + 8);
    ready_at = close_ev.size();
    for (int i = 0; i < ph.resync_fresh; i++) begin
      push_idle((ph.check_count + ph.data_count) / 4 + 4);
      push_token(ZqCloseRound, slot_after(fresh_slot, i), fresh_first + i, fresh_first + i,
                 kinds[i] == 1, masks[i]);
    end
    return r;
  endfunction

  // Directed resync far ahead behind a stalled decoder. The old rounds and a skip token for
  // far_jump rounds are handed over, then a final round in the slot the range would have
  // taken, all before the decoder becomes ready. While an old round holds the next round to
  // emit back, the final round is behind it by serial arithmetic but still ahead of the newest
  // handover, so its records must be kept. Send every position so that a frame read from the
  // previous contents of the slot cannot match by chance.
  function automatic int generate_far_resync(phase_t ph);
    int r, slot;
    logic [Positions-1:0] mask;
    start_events(ph);
    r = ph.start;
    slot = 0;
    for (int i = 0; i < ph.resync_old; i++) begin
      mask = push_round(ph, r, slot, 0);
      push_token(ZqCloseRound, slot, r, r, 1'b0, mask);
      r++;
      slot = slot_after(slot, 1);
    end

    for (int i = 0; i < ph.far_jump; i++) round_kind[round_key(gen, r+i)] = 2;
    push_token(ZqCloseSkip, slot, r, r + ph.far_jump - 1, 1'b0, '0);
    note_skip(r, r + ph.far_jump - 1);
    r += ph.far_jump;

    mask = push_round(ph, r, slot, 1);
    if ($countones(mask) != ph.check_count + ph.data_count) begin
      $fatal(1, "far resync: the final round must arrive in full, set miss_pct to 0");
    end

    // Records trail the handover by the lane latency, as from the tagger.
    push_token(ZqCloseRound, slot, r, r, 1'b1, mask);
    r++;
    push_idle(ZqLaneLatency + 8);
    ready_at = close_ev.size();
    return r;
  endfunction

  // Directed exact fit behind a stalled decoder. Frames fill the output FIFO until its free
  // beats are exactly those of the next frame, one more when a skipped range comes just
  // before it. That frame must be taken at once. One more round is then handed over, which
  // with depth 1 would drop the first had it been left waiting, and the decoder becomes ready.
  localparam int unsigned OutBeats = ZqCfgIq.out_fifo_depth;

  function automatic int frame_beats(int entries);
    return (entries + 5) / 4;
  endfunction

  function automatic int generate_fit(phase_t ph);
    int r, slot, target, fill, finals, detectors;
    int beats_detector, beats_final;
    int kinds[$];
    logic [Positions-1:0] mask;
    start_events(ph);
    ready_at = 0;
    beats_detector = frame_beats(ph.check_count);
    beats_final = frame_beats(ph.check_count + ph.data_count);
    target = (ph.exact_fit == 2) ? beats_final : beats_detector;
    fill = OutBeats - target - int'(ph.fit_gap);

    // fillers: the fewest final frames that leave a whole number of detector frames
    finals = 0;
    while (finals * beats_final <= fill && (fill - finals * beats_final) % beats_detector != 0) begin
      finals++;
    end
    if (finals * beats_final > fill) begin
      $fatal(1, "exact fit: %0d beats cannot be filled with frames of %0d and %0d beats", fill,
             beats_detector, beats_final);
    end
    detectors = (fill - finals * beats_final) / beats_detector;
    repeat (finals) kinds.push_back(1);
    repeat (detectors) kinds.push_back(0);
    kinds.shuffle();

    r = ph.start;
    slot = 0;
    foreach (kinds[i]) begin
      mask = push_round(ph, r, slot, kinds[i]);
      push_token(ZqCloseRound, slot, r, r, kinds[i] == 1, mask);
      r++;
      slot = slot_after(slot, 1);
    end

    // The skip token and the round follow each other, so the gap frame and the frame leave as
    // one job.
    if (ph.fit_gap) begin
      for (int i = 0; i < 3; i++) round_kind[round_key(gen, r+i)] = 2;
      mask = push_round(ph, r + 3, slot, ph.exact_fit - 1);
      push_token(ZqCloseSkip, slot, r, r + 2, 1'b0, '0);
      note_skip(r, r + 2);
      r += 3;
    end else begin
      mask = push_round(ph, r, slot, ph.exact_fit - 1);
    end
    push_token(ZqCloseRound, slot, r, r, ph.exact_fit == 2, mask);
    r++;
    slot = slot_after(slot, 1);

    mask = push_round(ph, r, slot, 0);
    push_token(ZqCloseRound, slot, r, r, 1'b0, mask);
    r++;
    push_idle(ZqLaneLatency + 8);
    ready_at = close_ev.size();
    return r;
  endfunction

  // Directed run of long skipped ranges behind a stalled decoder. Frames fill the output FIFO
  // exactly, so the gap frame finds no room and the long_skips ranges of long_jump rounds merge
  // into one range, which can reach 2^15 rounds or more. Two rounds follow, and with depth 1 the
  // first of them is dropped into the same range. Round numbers wrap inside a long range, so a
  // skipped number never overwrites the kind of a round handed over.
  function automatic int generate_long_gap(phase_t ph);
    int r, slot, frames;
    logic [Positions-1:0] mask;
    start_events(ph);
    if (OutBeats % frame_beats(ph.check_count) != 0) begin
      $fatal(1, "long gap: frames of %0d beats do not fill %0d beats", frame_beats(ph.check_count),
             OutBeats);
    end
    frames = OutBeats / frame_beats(ph.check_count);

    r = ph.start;
    slot = 0;
    for (int i = 0; i < frames; i++) begin
      mask = push_round(ph, r, slot, 0);
      push_token(ZqCloseRound, slot, r, r, 1'b0, mask);
      r++;
      slot = slot_after(slot, 1);
    end

    for (int k = 0; k < ph.long_skips; k++) begin
      for (int i = 0; i < ph.long_jump; i++) begin
        if (!round_kind.exists(round_key(gen, r + i))) round_kind[round_key(gen, r+i)] = 2;
      end
      push_token(ZqCloseSkip, slot, r, r + ph.long_jump - 1, 1'b0, '0);
      note_skip(r, r + ph.long_jump - 1);
      r += ph.long_jump;
    end

    for (int i = 0; i < 2; i++) begin
      mask = push_round(ph, r, slot, 0);
      push_token(ZqCloseRound, slot, r, r, 1'b0, mask);
      r++;
      slot = slot_after(slot, 1);
    end
    push_idle(ZqLaneLatency + 8);
    ready_at = close_ev.size();
    return r;
  endfunction

  // SPANS OF 2^16 ROUNDS AND MORE
  // Events are placed by the cycle in which they reach the assembler, counted from the phase
  // start. A record is sent Lat cycles ahead of it in the tagger-time lists, so every event sits
  // at SpanLead or later.
  localparam int unsigned SpanLead = ZqLaneLatency + 16;

  // Cycle of the phase at which the testbench samples the next round to emit, 0 when unused
  int span_probe_at = 0;
  int span_probe_round = -1;

  function automatic void span_pad(int size);
    while (close_ev.size() < size) close_ev.push_back('0);
    while (rec_ev.size() < close_ev.size()) rec_ev.push_back('0);
  endfunction

  function automatic void span_token(int at, zq_close_kind_e kind, int slot, int first, int last,
                                     bit final_round, logic [Positions-1:0] mask);
    span_pad(at + 1);
    if (close_ev[at].valid) $fatal(1, "span: two tokens in cycle %0d", at);
    close_ev[at] = make_token(kind, slot, first, last, final_round, mask);
  endfunction

  function automatic void span_skip(int at, int slot, int first, int last);
    for (int i = first; i <= last; i++) begin
      if (!round_kind.exists(round_key(gen, i))) round_kind[round_key(gen, i)] = 2;
    end
    span_token(at, ZqCloseSkip, slot, first, last, 1'b0, '0);
    note_skip(first, last);
  endfunction

  // Every position of one round, the record of its i-th position reaching the assembler in
  // cycle cycles[i]; returns the arrival mask.
  function automatic logic [Positions-1:0] span_round(phase_t ph, int r, int slot, int kind,
                                                      int cycles[$]);
    logic [Positions-1:0] mask;
    int n, index;
    n = ph.check_count + (kind == 1 ? ph.data_count : 0);
    if (cycles.size() != n) $fatal(1, "span: %0d cycles for %0d positions", cycles.size(), n);
    mask = '0;
    round_kind[round_key(gen, r)] = kind;
    for (int p = 0; p < n; p++) begin
      int llr;
      bit leak;
      leak = $urandom_range(99) < ph.leak_pct;
      llr = random_llr();
      mask[p] = 1'b1;
      measure[position_key(gen, r, p)] = {leak, leak, leak ? 8'd0 : 8'(llr)};
      index = cycles[p] - ZqLaneLatency;
      span_pad(index + 1);
      if (rec_ev[index].valid) $fatal(1, "span: two records in cycle %0d", cycles[p]);
      rec_ev[index] = '{1'b1, make_result(r, slot, p, ZqStNormal, llr, leak, 1'b0)};
    end
    return mask;
  endfunction

  function automatic void span_cycles(ref int cycles[$], input int first, input int count);
    for (int i = 0; i < count; i++) cycles.push_back(first + i);
  endfunction

  // Directed spans from the next round to emit to the end of the newest handover. The kept range
  // of the specification then wraps in 16 bits, but a record of a round not yet emitted must be
  // kept. Every round is a final round with every position sent, so a frame read from what its
  // slot held before shows in its data entries.
  //   1: skips of rounds start to start + 32767 and on to start + 65534, both still in the
  //      queue delay, then round start + 65535 into the slot of the first, the last of its
  //      records in the cycle of its handover.
  //   2: the same with that record one cycle after the handover.
  //   3: round start, a skip, round start + 300, two skips and round start + 65601 are handed
  //      over on consecutive cycles, 2^16 + 66 rounds in all. The records of round start + 300
  //      arrive after the last handover and before round start is waiting.
  //   4: round start waits at the head behind an output FIFO filled by the previous phase and a
  //      stalled decoder, then skips of 2^15 and 2^15 - 2 rounds and round start + 65535 with
  //      its records around its handover. The decoder becomes ready after that.
  function automatic int generate_span(phase_t ph);
    int s, n, t, last_at;
    int cycles[$];
    logic [Positions-1:0] mask;
    start_events(ph);
    ready_at = 0;
    span_probe_round = -1;
    s = ph.start;
    n = ph.check_count + ph.data_count;
    t = SpanLead;
    case (ph.span_case)
      1, 2: begin
        span_skip(t, 0, s, s + 32767);
        span_skip(t + 1, 0, s + 32768, s + 65534);
        span_cycles(cycles, t + 2, n - 1);
        cycles.push_back(ph.span_case == 1 ? t + n + 1 : t + n + 2);
        mask = span_round(ph, s + 65535, 0, 1, cycles);
        span_token(t + n + 1, ZqCloseRound, 0, s + 65535, s + 65535, 1'b1, mask);
        last_at = t + n + 2;
        s += 65536;
      end
      3: begin
        span_cycles(cycles, t - n, n);
        mask = span_round(ph, s, 0, 1, cycles);
        span_token(t, ZqCloseRound, 0, s, s, 1'b1, mask);
        span_skip(t + 1, 1, s + 1, s + 299);
        cycles.delete();
        span_cycles(cycles, t + 6, n);
        mask = span_round(ph, s + 300, 1, 1, cycles);
        span_token(t + 2, ZqCloseRound, 1, s + 300, s + 300, 1'b1, mask);
        span_skip(t + 3, 2, s + 301, s + 33068);
        span_skip(t + 4, 2, s + 33069, s + 65600);
        cycles.delete();
        span_cycles(cycles, t + 6 + n, n);
        mask = span_round(ph, s + 65601, 2, 1, cycles);
        span_token(t + 5, ZqCloseRound, 2, s + 65601, s + 65601, 1'b1, mask);
        last_at = t + 5 + 2 * n;
        s += 65602;
      end
      4: begin
        span_cycles(cycles, t - n, n);
        mask = span_round(ph, s, 0, 1, cycles);
        span_token(t, ZqCloseRound, 0, s, s, 1'b1, mask);
        span_skip(t + 30, 1, s + 1, s + 32768);
        span_skip(t + 31, 1, s + 32769, s + 65534);
        cycles.delete();
        span_cycles(cycles, t + 32, n);
        mask = span_round(ph, s + 65535, 1, 1, cycles);
        span_token(t + 31 + n, ZqCloseRound, 1, s + 65535, s + 65535, 1'b1, mask);
        last_at = t + 32 + n;
        ready_at = last_at + 100;
        s += 65536;
      end
      default: $fatal(1, "span: no case %0d", ph.span_case);
    endcase
    span_probe_at = ph.span_case == 3 ? t + 5 + n : last_at;
    span_pad(last_at + 1);
    push_idle(ZqLaneLatency + 8);
    if (ready_at != 0) span_pad(ready_at + 1);
    return s;
  endfunction

  // THREE RESYNCHRONISATIONS OVER HALF THE ROUND RANGE
  // Points of nine check channels, one a cycle, placed by their acceptance cycle at the tagger:
  // the record of a point accepted in cycle t reaches the assembler in cycle t + 22, and a round
  // closed or a resynchronisation completed in cycle c is handed over in cycle c + 5. Rounds
  // start to start + 10 are abandoned by a skip to start + 268, round start + 269 by a skip to
  // start + 17209 and round start + 17210 by a skip to start + 36596, all three at slot 0, and
  // the records of the two later rounds reach slot 0 after the third skip. Round start + 36597
  // then takes slot 0 with all nine checks.
  localparam int unsigned ChainChecks = 9;
  localparam int unsigned ChainRecordLag = ZqTaggerLatency + ZqLaneLatency;
  localparam int unsigned ChainReportLag = 5;

  // Record of the point accepted in cycle t. The frame expects the entries of a round handed over.
  function automatic void chain_point(int t, int r, int slot, int position, zq_status_e status,
                                      bit handed_over);
    int index, llr;
    index = t + ChainRecordLag - ZqLaneLatency;
    llr   = random_llr();
    if (handed_over) measure[position_key(gen, r, position)] = {2'b00, 8'(llr)};
    span_pad(index + 1);
    rec_ev[index] = '{
        1'b1,
        make_result(r, slot, position, status, llr, 1'b0, status == ZqStUnmapped)
    };
  endfunction

  // Points of one round at the given positions, one a cycle from cycle t; returns the mask.
  function automatic logic [Positions-1:0] chain_round(ref int t, input int r, input int slot,
                                                       input int positions[$]);
    logic [Positions-1:0] mask;
    mask = '0;
    round_kind[round_key(gen, r)] = 0;
    foreach (positions[i]) begin
      chain_point(t++, r, slot, positions[i], ZqStNormal, 1'b1);
      mask[positions[i]] = 1'b1;
    end
    return mask;
  endfunction

  function automatic int generate_resync_chain(phase_t ph);
    int s, t;
    int all[$];
    logic [Positions-1:0] mask;
    if (ph.check_count != ChainChecks) $fatal(1, "resync chain: needs %0d checks", ChainChecks);
    start_events(ph);
    ready_at = 0;
    s = ph.start;
    t = 0;
    for (int c = 0; c < ChainChecks; c++) all.push_back(c);

    // Rounds 5 to 9 in full, which opens rounds 0 to 4 empty, and two checks of round 10
    for (int r = 5; r <= 9; r++) begin
      for (int c = 0; c < ChainChecks; c++) chain_point(t++, s + r, r, c, ZqStNormal, 1'b0);
    end
    chain_point(t++, s + 10, 10, 1, ZqStNormal, 1'b0);
    chain_point(t++, s + 10, 10, 2, ZqStNormal, 1'b0);

    // First resynchronisation
    chain_point(t++, s + 268, 0, 3, ZqStOutOfRange, 1'b0);
    chain_point(t++, s + 268, 0, 4, ZqStOutOfRange, 1'b0);
    span_skip(t - 1 + ChainReportLag, 0, s, s + 268);

    // Round 269 with an unmapped point among its checks, then the second
    chain_point(t++, s + 269, 0, 5, ZqStNormal, 1'b0);
    chain_point(t++, s + 269, 0, 4, ZqStNormal, 1'b0);
    chain_point(t++, s + 277, 8, 0, ZqStUnmapped, 1'b0);
    chain_point(t++, s + 269, 0, 6, ZqStNormal, 1'b0);
    chain_point(t++, s + 269, 0, 7, ZqStNormal, 1'b0);
    chain_point(t++, s + 17208, 0, 3, ZqStOutOfRange, 1'b0);
    chain_point(t++, s + 17209, 0, 0, ZqStOutOfRange, 1'b0);
    span_skip(t - 1 + ChainReportLag, 0, s + 269, s + 17209);

    // Round 17210 with a duplicate, then the third
    for (int c = 4; c <= 7; c++) chain_point(t++, s + 17210, 0, c, ZqStNormal, 1'b0);
    chain_point(t++, s + 17210, 0, 6, ZqStDuplicate, 1'b0);
    chain_point(t++, s + 36595, 0, 7, ZqStOutOfRange, 1'b0);
    chain_point(t++, s + 36596, 0, 5, ZqStOutOfRange, 1'b0);
    span_skip(t - 1 + ChainReportLag, 0, s + 17210, s + 36596);

    // Round 36597 complete, handed over from its last check
    mask = chain_round(t, s + 36597, 0, all);
    span_token(t - 1 + ChainReportLag, ZqCloseRound, 0, s + 36597, s + 36597, 1'b0, mask);
    push_idle(ZqLaneLatency + 8);
    return s + 36598;
  endfunction

  // SKIPS OF 2^16 ROUNDS IN ALL
  // Same timing as the chain above. Rounds start to start + 2 arrive whole in slots 0 to 2, then
  // records of round start + 3 in slot 3 are abandoned by resyncs whose skips add up to 2^16
  // rounds (2^17 in case 5), all at slot 3. The new round start + 3 takes slot 3 with the number
  // of the abandoned round, and the abandoned records reach slot 3 after the new round's handover
  // and before its own records. Round start + 4 follows in slot 4. The gap frame erases every
  // stored value ahead of round start + 3, so only the detectors of round start + 4 show what it
  // measured.
  //   1: two checks, a record of position 1 abandoned, skips of 21846, 21846 and 21844 rounds
  //   2: two checks, the abandoned record in the cycle before the first pair, two skips of 2^15
  //      rounds with back-to-back pairs, the new round from the cycle after the second pair
  //   3: three checks, records of positions 1 and 2 abandoned, skips as in 1
  //   4: as 3, the new round without position 2, closed by its timer
  //   5: as 2 with four skips of 2^15 rounds, the third of which starts at the number and slot
  //      of the abandoned round
  //   6: as 1 with a record of position 0 of round start + 4 in slot 4 abandoned too, so that
  //      two rounds come back at their slots, and round start + 5 follows them
  localparam int unsigned WrapSlot = 3;

  // A timeout this short puts the new round's handover ahead of the abandoned records in case 4,
  // as its completion does in the other cases. The timer expires at the earliest the rules allow.
  localparam int unsigned WrapTimeout = 8;

  int wrap_token_at = -1;  // cycle of the latest handover or skip report

  // Handover of a round closed in cycle closed, one cycle after the previous token at the least
  function automatic void wrap_handover(int closed, int slot, int r, logic [Positions-1:0] mask);
    int at;
    at = closed + ChainReportLag;
    if (at <= wrap_token_at) at = wrap_token_at + 1;
    span_token(at, ZqCloseRound, slot, r, r, 1'b0, mask);
    wrap_token_at = at;
  endfunction

  // Two OUT_OF_RANGE points of round last, and the skip from first that they report
  function automatic void wrap_pair(ref int t, input int first, input int last,
                                    input int first_position, input int second_position);
    chain_point(t++, last, WrapSlot, first_position, ZqStOutOfRange, 1'b0);
    chain_point(t++, last, WrapSlot, second_position, ZqStOutOfRange, 1'b0);
    if (t - 1 + ChainReportLag <= wrap_token_at) begin
      $fatal(1, "resync wrap: skip report in cycle %0d, after a token in cycle %0d",
             t - 1 + ChainReportLag, wrap_token_at);
    end
    span_skip(t - 1 + ChainReportLag, WrapSlot, first, last);
    wrap_token_at = t - 1 + ChainReportLag;
  endfunction

  function automatic int generate_resync_wrap(phase_t ph);
    int s, t, count, opened, skips, next;
    int whole[$];
    logic [Positions-1:0] mask;
    count = ph.wrap_case inside {3, 4} ? 3 : 2;
    if (ph.check_count != count) begin
      $fatal(1, "resync wrap: case %0d needs %0d checks", ph.wrap_case, count);
    end
    start_events(ph);
    ready_at = 0;
    wrap_token_at = -1;
    s = ph.start;
    t = 0;
    for (int c = 0; c < count; c++) whole.push_back(c);

    // Rounds 0 to 2 whole
    for (int r = 0; r < 3; r++) begin
      mask = chain_round(t, s + r, r, whole);
      wrap_handover(t - 1, r, s + r, mask);
    end

    // Abandoned records
    for (int c = 1; c < count; c++) chain_point(t++, s + 3, WrapSlot, c, ZqStNormal, 1'b0);
    if (ph.wrap_case == 6) chain_point(t++, s + 4, WrapSlot + 1, 0, ZqStNormal, 1'b0);

    // Resynchronisations
    next = s + 3;
    if (ph.wrap_case inside {2, 5}) begin
      skips = ph.wrap_case == 2 ? 2 : 4;
      for (int k = 0; k < skips; k++) begin
        wrap_pair(t, next, next + 32767, k % 2, 1 - k % 2);
        next += 32768;
      end
    end else begin
      wrap_pair(t, next, s + 21848, 0, 1);
      wrap_pair(t, s + 21849, s + 43694, 1, 0);
      wrap_pair(t, s + 43695, s + 65538, 0, count - 1);
      next = s + 65539;
    end

    // New round 3, then round 4 and in case 6 round 5
    opened = t;
    if (ph.wrap_case == 4) begin
      mask = chain_round(t, next, WrapSlot, '{0, 1});
      wrap_handover(opened + WrapTimeout - 1, WrapSlot, next, mask);
    end else begin
      mask = chain_round(t, next, WrapSlot, whole);
      wrap_handover(t - 1, WrapSlot, next, mask);
    end
    for (int r = 1; r < (ph.wrap_case == 6 ? 3 : 2); r++) begin
      mask = chain_round(t, next + r, WrapSlot + r, whole);
      wrap_handover(t - 1, WrapSlot + r, next + r, mask);
    end

    push_idle(ZqLaneLatency + 8);
    if (ph.tready_mode == 3) ready_at = close_ev.size();
    return ph.wrap_case == 6 ? next + 3 : next + 2;
  endfunction

  int errors = 0;
  int checks = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("%s", msg);
  endfunction

  // FRAME CHECKER
  int chk_gen = 0;
  int exp_next = 0;
  bit [7:0] prev_value[Positions];
  bit prev_erased[Positions];
  int boundary_end[$];
  int boundary_gen[$];
  int boundary_start[$];
  int seen_frames = 0;
  int seen_gaps = 0;
  int seen_dropped = 0;
  int seen_skipped = 0;
  int dut_frames = 0;
  int dut_gaps = 0;
  int dut_dropped = 0;
  int dut_discards = 0;
  int phase_dropped = 0;
  int restarts_with_frames = 0;
  int reset_edges = 0;
  bit initial_reset = 1'b1;

  function automatic void erase_prev();
    for (int p = 0; p < Positions; p++) begin
      prev_erased[p] = 1'b1;
      prev_value[p]  = '0;
    end
  endfunction

  logic [ZqAxisDataW-1:0] beats[$];

  function automatic void switch_generation();
    while (boundary_end.size() != 0 && exp_next == boundary_end[0]) begin
      void'(boundary_end.pop_front());
      chk_gen  = boundary_gen.pop_front();
      exp_next = boundary_start.pop_front();
      erase_prev();
    end
  endfunction

  function automatic int saturated(int rounds);
    return rounds < 65535 ? rounds : 65535;
  endfunction

  // Latest gap frame as received
  int gap_first = 0;
  int gap_last = 0;
  int gap_count = 0;

  // A gap frame covers whole dropped rounds and skipped ranges from the next round to emit. Its
  // range ends at the first boundary that matches both its last round and its count, else at
  // the first that matches its last round.
  function automatic void check_gap(logic [ZqAxisDataW-1:0] beat);
    int next, total, ranges, dropped;
    int pick_total, pick_ranges, pick_dropped;
    bit picked;
    logic [ZqAxisDataW-1:0] want;
    gap_first = beat[31:16];
    gap_last  = beat[47:32];
    gap_count = beat[63:48];
    if (beats.size() != 1) fail($sformatf("gap frame of %0d beats", beats.size()));
    if (gap_first != exp_next) begin
      fail($sformatf("gap from round %0d, expected %0d", gap_first, exp_next));
    end
    while (skip_gen.size() != 0 && skip_gen[0] < chk_gen) begin
      fail($sformatf("skipped range from round %0d never named by a gap frame", skip_first[0]));
      void'(skip_gen.pop_front());
      void'(skip_first.pop_front());
      void'(skip_size.pop_front());
    end

    next = gap_first;
    total = 0;
    ranges = 0;
    dropped = 0;
    picked = 1'b0;
    {pick_total, pick_ranges, pick_dropped} = '0;
    while (total < 4 * 65536) begin
      longint key;
      key = round_key(chk_gen, next);
      if (ranges < skip_gen.size() && skip_gen[ranges] == chk_gen && skip_first[ranges] == next)
      begin
        total += skip_size[ranges];
        next = (next + skip_size[ranges]) & 16'hFFFF;
        ranges++;
      end else if (round_kind.exists(key) && round_kind[key] != 2) begin
        total++;
        dropped++;
        next = (next + 1) & 16'hFFFF;
      end else begin
        break;
      end
      if (((next - 1) & 16'hFFFF) == gap_last) begin
        if (!picked || saturated(total) == gap_count) begin
          picked = 1'b1;
          {pick_total, pick_ranges, pick_dropped} = {total, ranges, dropped};
        end
        if (saturated(total) == gap_count || (gap_count < 65535 && total >= gap_count)) break;
      end
    end

    if (!picked) begin
      fail($sformatf(
           "gap frame %0d to %0d (count %0d) ends at no dropped round or skipped range",
           gap_first,
           gap_last,
           gap_count
           ));
    end else begin
      want = zqm_gap_beat(gap_first, gap_last, longint'(pick_total));
      if (beat != want)
        fail($sformatf("gap frame %h, expected %h (%0d rounds)", beat, want, pick_total));
      repeat (pick_ranges) begin
        seen_skipped += skip_size.pop_front();
        void'(skip_gen.pop_front());
        void'(skip_first.pop_front());
      end
      seen_dropped += pick_dropped;
    end
    exp_next = (gap_last + 1) & 16'hFFFF;
    seen_gaps++;
    erase_prev();
  endfunction

  function automatic void check_frame();
    logic [ZqAxisDataW-1:0] head;
    int kind, count, round, c, n;
    longint rkey;
    bit [15:0] got[Positions+8];
    head = beats[0];
    switch_generation();
    kind  = head[1:0];
    count = head[10:2];
    round = head[31:16];
    checks++;
    if (head[15:11] != 0) fail($sformatf("reserved header bits %h", head[31:0]));
    if (kind == 2) begin
      check_gap(head);
      return;
    end
    if (round != exp_next) fail($sformatf("frame for round %0d, expected %0d", round, exp_next));
    rkey = round_key(chk_gen, round);
    if (!round_kind.exists(rkey) || round_kind[rkey] != kind) begin
      fail($sformatf("frame kind %0d for round %0d does not match", kind, round));
      exp_next = (round + 1) & 16'hFFFF;
      return;
    end
    c = gen_check[chk_gen];
    n = c + (kind == 1 ? gen_data[chk_gen] : 0);
    if (count != n) fail($sformatf("round %0d: count %0d, expected %0d", round, count, n));
    if (head[31:0] != zqm_frame_header(kind, n, round)) begin
      fail($sformatf(
           "round %0d: header %h, expected %h", round, head[31:0], zqm_frame_header(kind, n, round)
           ));
    end
    if (beats.size() != (n + 5) / 4) begin
      fail($sformatf("round %0d: %0d beats, expected %0d", round, beats.size(), (n + 5) / 4));
      exp_next = (round + 1) & 16'hFFFF;
      return;
    end

    // Entries as sent, and unused places
    foreach (got[p]) got[p] = '0;
    got[0] = beats[0][47:32];
    got[1] = beats[0][63:48];
    for (int k = 1; k < beats.size(); k++) begin
      for (int j = 0; j < 4; j++) got[4*k-2+j] = beats[k][16*j+:16];
    end
    for (int p = n; p < 4 * beats.size() - 2; p++) begin
      if (got[p] != 0) fail($sformatf("round %0d: unused place %0d is %h", round, p, got[p]));
    end

    // Expected entries
    for (int p = 0; p < n; p++) begin
      bit [9:0] cur;
      bit [15:0] want;
      longint key;
      key = position_key(chk_gen, round, p);
      cur = measure.exists(key) ? measure[key] : 10'h100;
      if (p < c) begin
        want = 16'(zqm_detector_entry(int'($signed(cur[7:0])), cur[8], cur[9],
                                      int'($signed(prev_value[p])), prev_erased[p]));
        prev_value[p] = cur[7:0];
        prev_erased[p] = cur[8];
      end else begin
        want = 16'(zqm_measurement_entry(int'(cur[7:0]), cur[8], cur[9]));
      end
      if (got[p] != want) begin
        fail($sformatf("round %0d entry %0d: got %h, expected %h", round, p, got[p], want));
      end
    end
    if (kind == 1) erase_prev();
    exp_next = (round + 1) & 16'hFFFF;
    seen_frames++;
  endfunction

endpackage
