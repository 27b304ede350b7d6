// Unit testbench of the detector assembler in the ADC build, records before and after handover.
module tb_zq_assembler_adc;

  import zq_pkg::*;
  import tb_zq_assembler_pkg::*;

  localparam zq_cfg_t Cfg = ZqCfgAdc;
  localparam int unsigned WaitLimit = 400000;
  localparam int unsigned QueueDelay = ZqLaneLatency + 2;  // handover to waiting, at the earliest
  localparam int unsigned QueueEntries = 32;

  `include "tb_zq_assembler_dut.svh"

  // OUTPUT READY

  always @(negedge clk_i) begin
    case (tready_mode)
      0: m_axis_det_rsp_i.tready <= 1'b1;
      1: m_axis_det_rsp_i.tready <= $urandom_range(99) < tready_pct;
      default: m_axis_det_rsp_i.tready <= 1'b0;
    endcase
  end

  // STIMULUS
  // A phase is a list of records and tokens by cycle from the phase start. Records ask for a
  // cycle and take the first free cycle from it; tokens take exactly their cycle.
  typedef struct {
    int at;
    zq_result_t res;
    longint key;  // round key of a record counted in its round's arrival mask, else -1
  } sched_t;

  sched_t sched[$];
  close_ev_t token_at[int];
  zq_result_t record_at[int];
  int ready_cycle = -1;  // phase cycle from which the decoder is ready, -1 when unused
  int snap_cycle = -1;  // phase cycle at which the counters are sampled
  int probe_cycle = -1;  // phase cycle at which the next round to emit is sampled
  int probe_round = -1;
  int snap_frames = 0;
  int snap_dropped = 0;
  int dut_gen = 0;  // generation of the tokens and records, as the tagger counts it
  int gen_floor = 0;  // first cycle for records of the generation of the latest skip
  int frames_before = 0;
  int gaps_before = 0;
  int dropped_before = 0;
  int drop_cycles[$];  // phase cycles of drops, from the assembler's registered increment

  // Cycle from which each round may be emitted: its handover plus the queue delay, and its
  // last counted record, from the phase start and then in absolute cycles
  int complete_in[longint];
  longint complete_at[longint];
  int handover_at[longint];
  int cycle = 0;
  int phase_start = 0;

  always @(posedge clk_i) cycle++;

  function automatic void add_token(int at, zq_close_kind_e kind, int slot, int first, int last,
                                    bit final_round, logic [Positions-1:0] mask);
    close_ev_t ce;
    if (token_at.exists(at)) $fatal(1, "tb: two tokens at cycle %0d", at);
    if (kind == ZqCloseSkip) gen_floor = at + 1;
    ce = make_token(kind, slot, first, last, final_round, mask);
    ce.token.generation = zq_gen_t'(dut_gen);
    token_at[at] = ce;
    if (kind == ZqCloseRound) handover_at[round_key(gen, first)] = at;
  endfunction

  function automatic void add_record(int at, zq_result_t res, longint key);
    sched.push_back('{at < 0 ? 0 : at, res, key});
  endfunction

  // A record that must reach the assembler in exactly this cycle, for a record not counted
  function automatic void pin_record(int at, zq_result_t res);
    if (record_at.exists(at)) $fatal(1, "tb: two records pinned to cycle %0d", at);
    record_at[at] = res;
  endfunction

  function automatic zq_result_t adc_result(int r, int slot, int p, zq_status_e status, int llr,
                                            bit leak, bit erasure, int generation);
    zq_result_t res;
    res = make_result(r, slot, p, status, llr, leak, erasure);
    res.rec.generation = zq_gen_t'(generation);
    res.rec.overrun = status == ZqStOverrun;
    res.rec.in_frame = status inside {ZqStNormal, ZqStOverrun};
    return res;
  endfunction

  // The records of one round at hand + [-early, late], one position held back to late_at when
  // late_at >= 0; returns the arrival mask.
  function automatic logic [Positions-1:0] make_round(int r, int slot, int kind, int hand,
                                                      int early, int late, int miss_pct,
                                                      int late_at = -1);
    logic [Positions-1:0] mask;
    int n, held;
    mask = '0;
    n = gen_check[gen] + (kind == 1 ? gen_data[gen] : 0);
    round_kind[round_key(gen, r)] = kind;
    held = late_at >= 0 ? $urandom_range(n - 1) : -1;
    for (int p = 0; p < n; p++) begin
      int llr, at;
      bit leak, overrun;
      if (p != held && $urandom_range(99) < miss_pct) continue;
      overrun = $urandom_range(99) < 5;
      leak = !overrun && $urandom_range(99) < 5;
      llr = overrun ? 0 : random_llr();
      mask[p] = 1'b1;
      measure[position_key(gen, r, p)] = {leak, overrun | leak, (overrun | leak) ? 8'd0 : 8'(llr)};
      // The tagger can give no record of a generation before the skip that starts it.
      at = (p == held) ? late_at : hand - early + int'($urandom_range(early + late));
      if (at < gen_floor) at = gen_floor + int'($urandom_range(early));
      add_record(at,
                 adc_result(r, slot, p, overrun ? ZqStOverrun : ZqStNormal, llr, leak, overrun,
                            dut_gen), round_key(gen, r));
    end
    add_token(hand, ZqCloseRound, slot, r, r, kind == 1, mask);
    return mask;
  endfunction

  // Records the assembler must ignore, anywhere in rounds and slots: statuses outside the frame,
  // and OVERRUN records that the rules would not have made NORMAL
  function automatic void add_junk(int at, int newest);
    zq_status_e junk[6] = '{
        ZqStDuplicate, ZqStLate, ZqStOutOfRange, ZqStUnmapped, ZqStExtra, ZqStOverrun
    };
    zq_status_e status;
    zq_result_t res;
    status = junk[$urandom_range(5)];
    res = adc_result(newest - 20 + $urandom_range(40), $urandom_range(127), $urandom_range(255),
                     status, random_llr(), 1'($urandom),
                     status inside {ZqStUnmapped, ZqStOverrun}, dut_gen);
    res.rec.in_frame = 1'b0;
    add_record(at, res, -1);
  endfunction

  // A record of a round behind the next round to emit, discarded
  function automatic void add_passed(int at, int start);
    add_record(at,
               adc_result(start - 1 - $urandom_range(50), $urandom_range(127), $urandom_range(255),
                          $urandom_range(1) ? ZqStNormal : ZqStOverrun, random_llr(), 1'b0, 1'b0,
                          dut_gen), -1);
    want_discards++;
  endfunction

  // Places the records in cycle order and notes when each round may leave.
  function automatic int place_records();
    int last;
    last = 0;
    sched.sort with (item.at);
    foreach (sched[i]) begin
      int at;
      at = sched[i].at;
      while (record_at.exists(at)) at++;
      record_at[at] = sched[i].res;
      if (sched[i].key >= 0) begin
        if (!complete_in.exists(sched[i].key) || complete_in[sched[i].key] < at) begin
          complete_in[sched[i].key] = at;
        end
      end
      if (at > last) last = at;
    end
    foreach (handover_at[k]) begin
      if (!complete_in.exists(k) || complete_in[k] < handover_at[k] + QueueDelay) begin
        complete_in[k] = handover_at[k] + QueueDelay;
      end
    end
    return last;
  endfunction

  function automatic void clear_events();
    sched.delete();
    token_at.delete();
    record_at.delete();
    handover_at.delete();
    complete_in.delete();
    ready_cycle = -1;
    snap_cycle  = -1;
    probe_cycle = -1;
    gen_floor   = 0;
  endfunction

  // OUTPUT RECORD
  typedef struct {
    int kind;
    int first;
    int last;
    int at;  // cycle of the last beat
  } out_t;

  out_t out_seq[$];

  // MONITOR
  bit stalled_q = 1'b0;
  zq_axis_req_t stalled_req;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (stalled_q && (m_axis_det_req_o !== stalled_req)) fail("m_axis_det changed while stalled");
      stalled_q   = m_axis_det_req_o.tvalid && !m_axis_det_rsp_i.tready;
      stalled_req = m_axis_det_req_o;
      if (m_axis_det_req_o.tvalid && m_axis_det_rsp_i.tready) begin
        beats.push_back(m_axis_det_req_o.tdata);
        if (m_axis_det_req_o.tlast) begin
          switch_generation();
          note_frame(beats[0]);
          check_frame();
          beats.delete();
        end
      end
      count_outputs();
    end else begin
      stalled_q = 1'b0;
    end
  end

  // A frame may leave only after its round waits: every counted record in and the queue delay
  // passed since the handover.
  function automatic void note_frame(logic [ZqAxisDataW-1:0] head);
    out_t o;
    o.kind  = head[1:0];
    o.first = head[31:16];
    o.last  = o.kind == 2 ? int'(head[47:32]) : o.first;
    o.at    = cycle;
    out_seq.push_back(o);
    if (o.kind != 2) begin
      longint key;
      key = round_key(chk_gen, o.first);
      if (complete_at.exists(key) && longint'(cycle) <= complete_at[key]) begin
        fail($sformatf("round %0d left in cycle %0d, before its last record in cycle %0d",
                       o.first, cycle, complete_at[key]));
      end
    end
    checks++;
  endfunction

  // SEQUENCING
  task automatic play(int length);
    phase_start = cycle;
    foreach (complete_in[k]) complete_at[k] = longint'(phase_start) + longint'(complete_in[k]);
    drop_cycles.delete();
    for (int t = 0; t < length; t++) begin
      @(negedge clk_i);
      if (t > 0 && counter_inc_o[ZqCntDroppedRounds] != 0) drop_cycles.push_back(t - 1);
      if (t == ready_cycle) tready_mode = 0;
      if (t == probe_cycle) probe_round = emit_round_o;
      if (t == snap_cycle) begin
        snap_frames  = dut_frames - frames_before;
        snap_dropped = dut_dropped - dropped_before;
      end
      close_valid_i = token_at.exists(t);
      close_i = token_at.exists(t) ? token_at[t].token : zq_close_t'({$urandom, $urandom});
      close_mask_i = token_at.exists(t) ? token_at[t].mask : '1;
      res_valid_i = record_at.exists(t);
      res_i = record_at.exists(t) ? record_at[t] : '0;
    end
    @(negedge clk_i);
    close_valid_i = 1'b0;
    res_valid_i   = 1'b0;
  endtask

  // Sets the counts and depth, and restarts at start unless this is the first phase after
  // reset. The next generation starts at start.
  task automatic begin_phase(int check_count, int data_count, int depth, int start, bit first,
                             int end_round);
    @(negedge clk_i);
    check_count_i = ZqCountW'(check_count);
    data_count_i = ZqCountW'(data_count);
    depth_i = ZqDepthW'(depth);
    round_start_i = zq_round_t'(start);
    repeat (3) @(negedge clk_i);
    if (!first) begin
      gen++;
      boundary_end.push_back(end_round & 16'hFFFF);
      boundary_gen.push_back(gen);
      boundary_start.push_back(start & 16'hFFFF);
      restart_i = 1'b1;
      @(negedge clk_i);
      restart_i = 1'b0;
      dut_gen++;
      if (emit_round_o != zq_round_t'(start)) fail("next round to emit not set by restart");
    end
    gen_check[gen] = check_count;
    gen_data[gen]  = data_count;
    clear_events();
    out_seq.delete();
    frames_before = seen_frames;
    gaps_before = seen_gaps;
    dropped_before = seen_dropped;
  endtask

  task automatic end_phase(string name, int rounds_end);
    wait_output_empty();
    if (exp_next != (rounds_end & 16'hFFFF)) begin
      fail($sformatf("%s: output stopped before round %0d, at %0d", name, rounds_end & 16'hFFFF,
                     exp_next));
    end
    compare_counters(name);
    $display("tb: %s, %0d frames, %0d gaps, %0d dropped, %0d discarded so far", name, seen_frames,
             seen_gaps, seen_dropped, want_discards);
  endtask

  // Expects exactly these frames and gap ranges in this phase.
  function automatic void expect_outputs(string name, out_t want[$]);
    if (out_seq.size() != want.size()) begin
      fail($sformatf("%s: %0d frames and gaps, expected %0d", name, out_seq.size(), want.size()));
    end
    foreach (want[i]) begin
      if (i >= out_seq.size()) break;
      if (out_seq[i].kind != want[i].kind || out_seq[i].first != want[i].first ||
          out_seq[i].last != want[i].last) begin
        fail($sformatf("%s: output %0d is kind %0d rounds %0d..%0d, expected kind %0d %0d..%0d",
                       name, i, out_seq[i].kind, out_seq[i].first, out_seq[i].last, want[i].kind,
                       want[i].first, want[i].last));
      end
    end
    checks++;
  endfunction

  // PHASES
  // Records from 300 cycles before to 1,300 cycles after their round's handover, in any order
  // across rounds, with the output ready. Handovers are far enough apart that no more than
  // DEPTH rounds wait, so every round leaves as a frame.
  task automatic phase_early_late(string name, int start, bit first, ref int end_round);
    int r, t, rounds, last;
    begin_phase(6, 2, 16, start, first, end_round);
    rounds = 60;
    r = start;
    t = 300;
    for (int i = 0; i < rounds; i++) begin
      t += 100 + $urandom_range(40);
      void'(make_round(r, i % 128, $urandom_range(99) < 25, t, 300, 1300, 10));
      r++;
    end
    for (int k = 0; k < 300; k++) add_junk($urandom_range(t + 1300), r);
    for (int k = 0; k < 20; k++) add_passed($urandom_range(t + 1300), start);
    last = place_records();
    play(last + 10);
    end_phase(name, r);
    if (seen_dropped != dropped_before || seen_gaps != gaps_before) begin
      fail($sformatf("%s: rounds dropped", name));
    end
    end_round = r;
  endtask

  // A head round waits for one late record while the decoder is stalled and later rounds
  // complete behind it. None of them may leave before it. Once it completes it is taken, and
  // while it is being emitted the later rounds are dropped down to DEPTH; those are written
  // after a gap frame when the decoder resumes.
  task automatic phase_late_head(string name, int depth, int start, ref int end_round);
    localparam int unsigned Later = 6;
    out_t want[$];
    int rounds, late_at, last;
    begin_phase(40, 0, depth, start, 1'b0, end_round);
    tready_mode = 3;
    rounds = depth + Later;
    late_at = 900;
    void'(make_round(start, 0, 0, 120, 100, 0, 0, late_at));
    for (int i = 1; i <= rounds; i++) begin
      void'(make_round(start + i, i, 0, 200 + 10 * i, 60, 0, 5));
    end
    for (int k = 0; k < 40; k++) add_junk($urandom_range(1000), start + rounds);
    snap_cycle  = late_at - 1;
    ready_cycle = late_at + 200;
    last = place_records();
    play(last > ready_cycle ? last + 10 : ready_cycle + 10);
    end_phase(name, start + rounds + 1);
    if (snap_frames != 0 || snap_dropped != 0) begin
      fail($sformatf("%s: %0d frames and %0d drops before the head round was complete", name,
                     snap_frames, snap_dropped));
    end
    want.push_back('{0, start & 16'hFFFF, start & 16'hFFFF, 0});
    want.push_back('{2, (start + 1) & 16'hFFFF, (start + Later) & 16'hFFFF, 0});
    for (int i = Later + 1; i <= rounds; i++) begin
      want.push_back('{0, (start + i) & 16'hFFFF, (start + i) & 16'hFFFF, 0});
    end
    expect_outputs(name, want);
    end_round = start + rounds + 1;
  endtask

  // A resynchronisation abandons three held rounds while older rounds still wait for late
  // records. Records of the abandoned rounds arrive before and after the skip, some on the
  // slots that the new rounds take and three in the cycles around it, and every one of them is
  // discarded. The first new round lacks a record for long, so the gap frame must go ahead
  // alone once the old rounds have left.
  task automatic phase_stale(string name, int start, ref int end_round);
    localparam int unsigned Old = 4;
    localparam int unsigned Abandoned = 3;
    localparam int unsigned Fresh = 6;
    localparam int unsigned Jump = 500;
    localparam int unsigned SkipAt = 300;
    localparam int unsigned FreshLate = 1400;
    out_t want[$];
    int r, old_gen, last, fresh_first;
    begin_phase(10, 3, 16, start, 1'b0, end_round);
    r = start;
    for (int i = 0; i < Old; i++) begin
      void'(make_round(r, i, $urandom_range(1), 100 + 10 * i, 100, 600, 10));
      r++;
    end
    old_gen = dut_gen;
    for (int i = 0; i < Abandoned; i++) begin
      for (int k = 0; k < 6; k++) begin
        add_record(50 + $urandom_range(900),
                   adc_result(r + i, Old + i, $urandom_range(12), ZqStNormal, random_llr(), 1'b0,
                              1'b0, old_gen), -1);
        want_discards++;
      end
      pin_record(SkipAt - 1 + i,
                 adc_result(r + i, Old + i, $urandom_range(12), ZqStNormal, random_llr(), 1'b0,
                            1'b0, old_gen));
      want_discards++;
    end
    for (int i = 0; i < Jump; i++) round_kind[round_key(gen, r+i)] = 2;
    dut_gen++;
    add_token(SkipAt, ZqCloseSkip, Old, r, r + Jump - 1, 1'b0, '0);
    note_skip(r, r + Jump - 1);
    r += Jump;
    fresh_first = r;
    for (int i = 0; i < Fresh; i++) begin
      void'(make_round(r, Old + i, $urandom_range(1), 400 + 60 * i, 60, 500, 10,
                       i == 0 ? FreshLate : -1));
      r++;
    end
    for (int k = 0; k < 60; k++) add_junk($urandom_range(1500), r);
    for (int k = 0; k < 10; k++) add_passed($urandom_range(1500), start);
    last = place_records();
    play(last + 10);
    end_phase(name, r);
    for (int i = 0; i < Old; i++) want.push_back('{0, start + i, start + i, 0});
    want.push_back('{2, (start + Old) & 16'hFFFF, (start + Old + Jump - 1) & 16'hFFFF, 0});
    for (int i = 0; i < Fresh; i++) begin
      want.push_back('{0, (fresh_first + i) & 16'hFFFF, (fresh_first + i) & 16'hFFFF, 0});
    end
    foreach (out_seq[i]) out_seq[i].kind = out_seq[i].kind == 2 ? 2 : 0;
    expect_outputs(name, want);
    if (out_seq.size() > Old && longint'(out_seq[Old].at) >= complete_at[round_key(gen, fresh_first)]) begin
      fail($sformatf("%s: gap frame left in cycle %0d, not before round %0d was complete", name,
                     out_seq[Old].at, fresh_first));
    end
    end_round = r;
  endtask

  // A head round lacks a record while 30 more tokens queue behind it, rounds and skips in turn.
  // At 31 of 32 entries the head is dropped at once, not complete, and its late record is then
  // discarded. Fifteen rounds behind it do not exceed DEPTH, so no other round is dropped.
  task automatic phase_capacity(string name, int start, ref int end_round);
    localparam int unsigned Behind = QueueEntries - 2;
    out_t want[$];
    int r, t, slot, last, late_at;
    begin_phase(2, 0, 16, start, 1'b0, end_round);
    late_at = 3000;
    void'(make_round(start, 0, 0, 50, 30, 0, 0, late_at));
    want_discards++;
    r = start + 1;
    slot = 1;
    t = 50;
    for (int i = 1; i <= Behind + 10; i++) begin
      t += 8;
      if (i % 2 == 0) begin
        for (int k = 0; k < 2; k++) round_kind[round_key(gen, r+k)] = 2;
        dut_gen++;
        add_token(t, ZqCloseSkip, slot, r, r + 1, 1'b0, '0);
        note_skip(r, r + 1);
        r += 2;
      end else begin
        void'(make_round(r, slot, 0, t, 40, 0, 0));
        r++;
        slot++;
      end
    end
    last = place_records();
    play(last + 10);
    end_phase(name, r);
    if (seen_dropped - dropped_before != 1) begin
      fail($sformatf("%s: %0d rounds dropped, expected 1", name, seen_dropped - dropped_before));
    end
    if (out_seq.size() == 0 || out_seq[0].kind != 2 || out_seq[0].first != (start & 16'hFFFF)) begin
      fail($sformatf("%s: the head round was not dropped first", name));
    end
    end_round = r;
  endtask

  // A round that does not fit the output blocks the head behind a stalled decoder while a skip,
  // a round short of a record and a run of tokens one a cycle queue behind it. At 31 entries
  // the heads are dropped at once, and the short round reaches the head with a gap pending, the
  // emitter idle and credits left. It must be dropped into that gap, with no gap frame alone.
  task automatic phase_crowded_gap(string name, int start, ref int end_round);
    localparam int unsigned Run = 32;
    int r, slot, t, last, short_round;
    bit short_dropped;
    begin_phase(256, 0, 16, start, 1'b0, end_round);
    tready_mode = 3;
    r = start;
    slot = 0;
    for (int i = 0; i < 2; i++) begin
      void'(make_round(r, slot, 0, 60 + 40 * i, 50, 0, 90));
      r++;
      slot++;
    end
    for (int k = 0; k < 2; k++) round_kind[round_key(gen, r+k)] = 2;
    dut_gen++;
    add_token(101, ZqCloseSkip, slot, r, r + 1, 1'b0, '0);
    note_skip(r, r + 1);
    r += 2;
    short_round = r;
    void'(make_round(r, slot, 0, 102, 0, 0, 90, 2000));
    want_discards++;
    r++;
    slot++;
    t = 102;
    for (int i = 1; i <= Run; i++) begin
      t++;
      if (i % 3 == 0) begin
        void'(make_round(r, slot, 0, t, 5, 0, 90));
        r++;
        slot++;
      end else begin
        round_kind[round_key(gen, r)] = 2;
        dut_gen++;
        add_token(t, ZqCloseSkip, slot, r, r, 1'b0, '0);
        note_skip(r, r);
        r++;
      end
    end
    ready_cycle = 1000;
    last = place_records();
    play(last + 10);
    end_phase(name, r);
    short_dropped = 1'b0;
    foreach (out_seq[i]) begin
      if (out_seq[i].kind == 2 && $signed(16'(short_round - out_seq[i].first)) >= 0 &&
          $signed(16'(out_seq[i].last - short_round)) >= 0) begin
        short_dropped = 1'b1;
      end
    end
    if (!short_dropped) fail($sformatf("%s: round %0d was not dropped", name, short_round));
    end_round = r;
  endtask

  // A round short of records is dropped at once when the 31st token enters the queue, 21
  // cycles after its handover, while its missing records arrive one a cycle around that time.
  // A record is checked in the cycle after it reaches the assembler, so those that reach it
  // from the cycle before the drop on are discarded and counted, and the earlier ones are
  // written into the released slot. The rounds after it reuse its slot 128 rounds later in the
  // same generation, so a record counted into the freed slot would complete that round early.
  task automatic phase_drop_edge(string name, int start, ref int end_round);
    localparam int unsigned Behind = QueueEntries - 2;
    localparam int unsigned Spread = 12;
    localparam int unsigned After = 140;
    localparam int unsigned Spacing = 20;  // the records of a round fit between handovers
    int r, t, last, drop_at, want, discards_before, seen;
    int pinned[$];
    logic [Positions-1:0] mask;
    begin_phase(16, 0, 16, start, 1'b0, end_round);
    r = start;
    t = 50;
    drop_at = t + Spacing * Behind + QueueDelay;
    round_kind[round_key(gen, r)] = 0;
    mask = '0;
    for (int p = 0; p < 16; p++) begin
      int llr, at;
      llr = random_llr();
      mask[p] = 1'b1;
      measure[position_key(gen, r, p)] = {1'b0, 1'b0, 8'(llr)};
      at = p < 4 ? t - 20 + p : drop_at - int'(Spread / 2) + p - 4;
      pin_record(at, adc_result(r, 0, p, ZqStNormal, llr, 1'b0, 1'b0, dut_gen));
      if (p >= 4) pinned.push_back(at);
    end
    add_token(t, ZqCloseRound, 0, r, r, 1'b0, mask);
    r++;
    for (int i = 1; i <= Behind + After; i++) begin
      t += Spacing;
      void'(make_round(r, i % 128, 0, t, Spacing - 2, 0, 10));
      r++;
    end
    discards_before = dut_discards;
    last = place_records();
    play(last + 10);
    wait_output_empty();
    if (drop_cycles.size() == 0 || drop_cycles[0] != drop_at) begin
      fail($sformatf("%s: first drop in cycle %0d, expected in cycle %0d", name,
                     drop_cycles.size() ? drop_cycles[0] : -1, drop_at));
    end
    want = 0;
    foreach (pinned[i]) if (pinned[i] >= drop_at - 1) want++;
    seen = dut_discards - discards_before;
    if (seen != want) begin
      fail($sformatf("%s: %0d records discarded, expected %0d (those from cycle %0d on)", name,
                     seen, want, drop_at - 1));
    end
    want_discards += want;
    end_phase(name, r);
    if (out_seq.size() == 0 || out_seq[0].kind != 2 || out_seq[0].first != (start & 16'hFFFF)) begin
      fail($sformatf("%s: the head round was not dropped first", name));
    end
    end_round = r;
  endtask

  // Random traffic: records early and late, skips with abandoned records, decoder stalls and
  // a small DEPTH. Frames and gaps are checked against the rounds, and no round leaves early.
  task automatic phase_random(string name, int start, int depth, ref int end_round);
    int r, t, slot, last, rounds;
    begin_phase(1 + $urandom_range(30), $urandom_range(6), depth, start, 1'b0, end_round);
    tready_mode = 1;
    tready_pct = 40;
    rounds = 300;
    r = start;
    t = 200;
    slot = 0;
    for (int i = 0; i < rounds; i++) begin
      t += 10 + $urandom_range(60);
      if ($urandom_range(99) < 6) begin
        int len, old_gen;
        len = 1 + $urandom_range(60);
        old_gen = dut_gen;
        for (int k = 0; k < $urandom_range(4); k++) begin
          add_record(t - 200 + $urandom_range(400),
                     adc_result(r + $urandom_range(len - 1), (slot + $urandom_range(3)) % 128,
                                $urandom_range(gen_check[gen] - 1), ZqStNormal, random_llr(), 1'b0,
                                1'b0, old_gen), -1);
          want_discards++;
        end
        for (int k = 0; k < len; k++) round_kind[round_key(gen, r+k)] = 2;
        dut_gen++;
        add_token(t, ZqCloseSkip, slot, r, r + len - 1, 1'b0, '0);
        note_skip(r, r + len - 1);
        r += len;
      end else begin
        void'(make_round(r, slot, $urandom_range(99) < 20, t, 200, 400, 10));
        r++;
        slot = (slot + 1) % 128;
      end
      if ($urandom_range(99) < 30) add_junk(t + $urandom_range(100), r);
    end
    last = place_records();
    play(last + 10);
    end_phase(name, r);
    end_round = r;
  endtask

  // SPANS OF 2^16 ROUNDS AND MORE
  // A final round with every position sent, the record of its i-th position pinned to
  // cycles[i] and its token at hand
  function automatic void pinned_round(int r, int slot, int hand, int cycles[$]);
    logic [Positions-1:0] mask;
    int n;
    n = gen_check[gen] + gen_data[gen];
    if (cycles.size() != n) $fatal(1, "tb: %0d cycles for %0d positions", cycles.size(), n);
    mask = '0;
    round_kind[round_key(gen, r)] = 1;
    for (int p = 0; p < n; p++) begin
      int llr;
      llr = random_llr();
      mask[p] = 1'b1;
      measure[position_key(gen, r, p)] = {2'b00, 8'(llr)};
      pin_record(cycles[p], adc_result(r, slot, p, ZqStNormal, llr, 1'b0, 1'b0, dut_gen));
    end
    add_token(hand, ZqCloseRound, slot, r, r, 1'b1, mask);
  endfunction

  function automatic void span_skip(int at, int slot, int first, int last);
    for (int i = first; i <= last; i++) begin
      if (!round_kind.exists(round_key(gen, i))) round_kind[round_key(gen, i)] = 2;
    end
    dut_gen++;
    add_token(at, ZqCloseSkip, slot, first, last, 1'b0, '0);
    note_skip(first, last);
  endfunction

  // Spans from the next round to emit to the end of the newest handover that wrap the kept
  // range of the specification. With variant 1 or 2, skips of rounds 0 to 32,767 and 32,768 to
  // 65,534 wait in the queue delay while round 65,535 is handed over into the slot of the first,
  // the last of its records in the cycle of the handover or one cycle after. With variant 3,
  // round start waits for a late record while a skip of 2^15 rounds, round start + 32,769 and
  // another skip of 2^15 rounds are handed over, and most records of that round arrive after
  // the second skip, 2^16 + 2 rounds past the next round to emit.
  task automatic phase_span(string name, int variant, int start, ref int end_round);
    localparam int unsigned Checks = 6;
    localparam int unsigned Data = 4;
    out_t want[$];
    int cycles[$];
    int older, last, n;
    n = Checks + Data;
    begin_phase(Checks, Data, 16, start, 1'b0, end_round);
    if (variant != 3) begin
      span_skip(100, 0, start, start + 32767);
      span_skip(101, 0, start + 32768, start + 65534);
      for (int i = 0; i < n - 1; i++) cycles.push_back(102 + i);
      cycles.push_back(variant == 1 ? 102 + n - 1 : 102 + n);
      pinned_round(start + 65535, 0, 102 + n - 1, cycles);
      probe_cycle = cycles[$];
      want.push_back('{2, start & 16'hFFFF, (start + 65534) & 16'hFFFF, 0});
      want.push_back('{1, (start + 65535) & 16'hFFFF, (start + 65535) & 16'hFFFF, 0});
      end_round = start + 65536;
    end else begin
      for (int i = 0; i < n - 1; i++) cycles.push_back(90 + i);
      cycles.push_back(600);
      pinned_round(start, 0, 100, cycles);
      span_skip(110, 1, start + 1, start + 32768);
      older = start + 32769;
      cycles.delete();
      for (int i = 0; i < n; i++) cycles.push_back(i < 3 ? 111 + i : 130 + i);
      pinned_round(older, 1, 115, cycles);
      span_skip(120, 2, older + 1, older + 32768);
      probe_cycle = cycles[$];
      want.push_back('{1, start & 16'hFFFF, start & 16'hFFFF, 0});
      want.push_back('{2, (start + 1) & 16'hFFFF, (start + 32768) & 16'hFFFF, 0});
      want.push_back('{1, older & 16'hFFFF, older & 16'hFFFF, 0});
      want.push_back('{2, (older + 1) & 16'hFFFF, (older + 32768) & 16'hFFFF, 0});
      end_round = older + 32769;
    end
    // every record is pinned, so the phase lasts to the last pinned cycle
    last = place_records();
    foreach (record_at[at]) if (at > last) last = at;
    foreach (token_at[at]) if (at > last) last = at;
    play(last + 30);
    end_phase(name, end_round);
    expect_outputs(name, want);
    if (probe_round != (start & 16'hFFFF))
      fail($sformatf("%s: next round to emit %0d at the last record, expected %0d", name,
                     probe_round, start & 16'hFFFF));
  endtask

  // +span_variant=N plays only that variant after the first phase.
  task automatic run_spans();
    automatic int end_round = 0;
    int only;
    if (!$value$plusargs("span_variant=%d", only)) only = 0;
    phase_early_late("early and late records, slots filled", 0, 1'b1, end_round);
    if (only == 0 || only == 1)
      phase_span("span of 2^16 rounds, record in the handover cycle", 1, 0, end_round);
    if (only == 0 || only == 2)
      phase_span("span of 2^16 rounds, record one cycle after the handover", 2, 0, end_round);
    if (only == 0 || only == 3)
      phase_span("span of 2^16 + 2 rounds behind a head round short of a record", 3, 1000,
                 end_round);
    wait_output_empty();
    compare_counters("end");
  endtask

  initial begin
    automatic int end_round = 0;
    string test;
    init_reference();
    erase_prev();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    if (!$value$plusargs("test=%s", test)) test = "all";
    if (test == "span") begin
      run_spans();
      $display("tb_zq_assembler_adc: %0d passed, %0d failed",
               checks > errors ? checks - errors : 0, errors);
      if (errors != 0) $fatal(1, "tb_zq_assembler_adc: %0d errors", errors);
      $finish;
    end else if (test != "all") begin
      $fatal(1, "tb_zq_assembler_adc: no test %s", test);
    end

    phase_early_late("early and late records", 0, 1'b1, end_round);
    phase_late_head("late head round, stalled decoder, depth 1", 1, 1000, end_round);
    phase_late_head("late head round, stalled decoder, depth 4", 4, 2000, end_round);
    phase_stale("records of abandoned rounds", 3000, end_round);
    phase_capacity("capacity drop of a round not complete", 5000, end_round);
    phase_crowded_gap("capacity drop with a gap pending", 6000, end_round);
    phase_drop_edge("capacity drop while the missing records arrive", 7000, end_round);
    phase_early_late("early and late records across the round wrap", 65500, 1'b0, end_round);
    phase_random("random, depth 1", 10000, 1, end_round);
    phase_random("random, depth 4", 20000, 4, end_round);
    phase_random("random, depth 16", 30000, 16, end_round);

    wait_output_empty();
    compare_counters("end");
    $display("tb_zq_assembler_adc: %0d passed, %0d failed", checks > errors ? checks - errors : 0,
             errors);
    if (errors != 0) $fatal(1, "tb_zq_assembler_adc: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * 20_000_000);
    $fatal(1, "tb_zq_assembler_adc: timeout");
  end

endmodule
