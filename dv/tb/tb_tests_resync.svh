  // RESYNCHRONISATIONS A FEW CYCLES APART
  // Each resynchronisation starts its new rounds in the slot of the first
  // skipped round, so rounds 269, 17210 and 36597 all use slot 0. The records
  // of round 269 reach that slot only after the third skip has been reported,
  // when the three skips together span more than 2^15 rounds. The arrival
  // mask of round 36597 hides them, so that round must leave whole, and no
  // record may be discarded.
  typedef struct {
    int check;  // check index, -1 for the disabled channel
    logic [15:0] round;
    zq_status_e status;
  } span_point_t;

  function automatic span_point_t span_point(input int check, input int round,
                                             input zq_status_e status);
    span_point_t point;
    point.check = check;
    point.round = 16'(round);
    point.status = status;
    return point;
  endfunction

  // Gap frames from first on name consecutive ranges up to last, with counts that add up.
  function automatic int span_gap_frames(input logic [15:0] first, input logic [15:0] last);
    logic [15:0] next = first;
    int gaps = 0;
    foreach (frames[f]) begin
      if (frames[f].kind != ZqFrameGap) continue;
      if (frames[f].round != next)
        fail($sformatf("gap frame from round %0d, expected %0d", frames[f].round, next));
      if (frames[f].rounds != int'(16'(frames[f].last - frames[f].round)) + 1)
        fail($sformatf("gap frame %0d to %0d counts %0d", frames[f].round, frames[f].last,
                       frames[f].rounds));
      next = frames[f].last + 16'd1;
      gaps++;
    end
    if (next != last + 16'd1)
      fail($sformatf("gap frames end at round %0d, expected %0d", next - 16'd1, last));
    return gaps;
  endfunction

  // One record for each of the points sent, accepted on consecutive clocks.
  function automatic void span_check_clocks(input int points);
    if (fb_log.size() != points)
      fail($sformatf("%0d records, %0d points sent", fb_log.size(), points));
    foreach (fb_log[k])
      if (k > 0 && k < points && fb_log[k].accepted != fb_log[0].accepted + 64'(k))
        fail($sformatf("point %0d accepted in cycle %0d, not on the clock after point %0d", k,
                       fb_log[k].accepted, k - 1));
  endfunction

  // One record for each point, on consecutive clocks, with the planned round and status.
  function automatic void span_check_plan(input span_point_t plan[$]);
    span_check_clocks(plan.size());
    foreach (fb_log[k]) begin
      if (k >= plan.size()) break;
      if (fb_log[k].record.round != plan[k].round || fb_log[k].record.status != plan[k].status)
        fail($sformatf("point %0d: round %0d status %0d, expected round %0d status %0d", k,
                       fb_log[k].record.round, fb_log[k].record.status, plan[k].round,
                       plan[k].status));
    end
  endfunction

  task automatic span_counter(input int index, input longint expected);
    /* verilator no_inline_task */
    logic [31:0] value;
    reg_read(ZqRegCounterBase + 16'(4 * index), value);
    if (value != 32'(expected))
      fail($sformatf("CNT_%s %0d, expected %0d", counter_name(index), value, expected));
  endtask

  task automatic test_resync_span();
    span_point_t plan[$];
    logic [63:0] points[$];
    int unmapped, channel, gaps;

    reset_block();
    bring_up(9, 0, 300, 16, 16'd0, 64'($urandom), 2, 0.0);
    unmapped = unmapped_channel();
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkAlways);
    fb_log.delete();
    keep_fb_log = 1;

    // rounds 5 to 9 whole, which opens rounds 0 to 4 empty, and two checks of round 10
    for (int r = 5; r <= 9; r++)
      for (int i = 0; i < 9; i++) plan.push_back(span_point(i, r, ZqStNormal));
    plan.push_back(span_point(1, 10, ZqStNormal));
    plan.push_back(span_point(2, 10, ZqStNormal));

    // first skip, 0 to 268
    plan.push_back(span_point(3, 268, ZqStOutOfRange));
    plan.push_back(span_point(4, 268, ZqStOutOfRange));
    plan.push_back(span_point(5, 269, ZqStNormal));
    plan.push_back(span_point(4, 269, ZqStNormal));
    plan.push_back(span_point(-1, 277, ZqStUnmapped));
    plan.push_back(span_point(6, 269, ZqStNormal));
    plan.push_back(span_point(7, 269, ZqStNormal));

    // second skip, 269 to 17209
    plan.push_back(span_point(3, 17208, ZqStOutOfRange));
    plan.push_back(span_point(0, 17209, ZqStOutOfRange));
    for (int i = 4; i <= 7; i++) plan.push_back(span_point(i, 17210, ZqStNormal));
    plan.push_back(span_point(6, 17210, ZqStDuplicate));

    // third skip, 17210 to 36596, then round 36597 whole
    plan.push_back(span_point(7, 36595, ZqStOutOfRange));
    plan.push_back(span_point(5, 36596, ZqStOutOfRange));
    for (int i = 0; i < 9; i++) plan.push_back(span_point(i, 36597, ZqStNormal));

    foreach (plan[k]) begin
      channel = plan[k].check < 0 ? unmapped : check_channel[plan[k].check];
      points.push_back(shot_point(channel, plan[k].round, 1'b0));
    end
    push_points(points);
    finish_run();

    // one point per clock, each with the status of the rules
    span_check_plan(plan);

    // rounds 0 to 36596 inside gap frames, then round 36597 with every detector erased
    gaps = span_gap_frames(16'd0, 16'd36596);
    if (frames.size() != gaps + 1 || frames[$].kind != ZqFrameDetector ||
        frames[$].round != 16'd36597)
      fail($sformatf("%0d frames and %0d gap frames, expected the gap frames and round 36597",
                     frames.size(), gaps));
    expect_all_erased(16'd36597, "first frame after the gap frames");

    span_counter(ZqCntResync, 3);
    span_counter(ZqCntSkippedRounds, 36597);
    span_counter(ZqCntOutOfRange, 6);
    span_counter(ZqCntDuplicate, 1);
    span_counter(ZqCntUnmapped, 1);
    span_counter(ZqCntLate, 0);
    span_counter(ZqCntTimeout, 0);
    span_counter(ZqCntFrames, 1);
    span_counter(ZqCntGapFrames, gaps);
    span_counter(ZqCntDroppedRounds, 0);
    span_counter(ZqCntDiscarded, 0);
    keep_fb_log = 0;
  endtask

  // RANDOM CHAINS OF RESYNCHRONISATIONS
  // Runs of a few rounds, some left incomplete, alternate with chains of two
  // to four resynchronisations whose jumps add up to 33,000 to 60,000 rounds.
  // The pairs of a chain are a few cycles apart, with points of the new
  // window's first rounds between them, and an UNMAPPED point sometimes
  // separates the two entries of a pair. Points flow at one per clock into a
  // ready decoder. The environment checks every record, frame and counter
  // against the model, and the test the counts that follow from what it sent.
  // In every other trial each chain starts at least 60 cycles after the last
  // one, once its skipped ranges have left. Fewer than 2^16 rounds are then in
  // flight, so no record may be discarded. In the others the chains follow
  // each other at once, and records of abandoned rounds may be discarded.
  int span_pairs;

  function automatic logic [63:0] span_check_point(input logic [15:0] round);
    return shot_point(check_channel[$urandom_range(check_count - 1, 0)], round, 1'b0);
  endfunction

  // A few rounds from next on, each whole or with points left out.
  function automatic void span_rounds(ref logic [63:0] points[$], inout logic [15:0] next,
                                      input int count);
    logic [63:0] batch[$];
    for (int r = 0; r < count; r++) begin
      batch.delete();
      round_points(next, $urandom_range(9, 0) == 0, batch);
      if ($urandom_range(3, 0) == 0)
        repeat ($urandom_range(batch.size() - 1, 1))
          batch.delete($urandom_range(batch.size() - 1, 0));
      if ($urandom_range(4, 0) == 0)
        batch.push_back(batch[$urandom_range(batch.size() - 1, 0)]);
      foreach (batch[k]) points.push_back(batch[k]);
      next++;
    end
  endfunction

  // Jumps of shortest to longest rounds that add up to total.
  function automatic void span_jumps(input int resyncs, input int total, ref int jumps[$],
                                     input int shortest = 40, input int longest = 32000);
    int left, lowest, highest;
    left = total;
    jumps.delete();
    for (int k = 0; k < resyncs - 1; k++) begin
      lowest = left - longest * (resyncs - 1 - k);
      highest = left - shortest * (resyncs - 1 - k);
      if (lowest < shortest) lowest = shortest;
      if (highest > longest) highest = longest;
      jumps.push_back($urandom_range(highest, lowest));
      left -= jumps[$];
    end
    jumps.push_back(left);
  endfunction

  function automatic void span_chain(ref logic [63:0] points[$], inout logic [15:0] next,
                                     input int unmapped);
    int jumps[$];
    logic [15:0] first, second, newest;
    span_jumps($urandom_range(4, 2), $urandom_range(60000, 33000), jumps);
    foreach (jumps[k]) begin
      first = next + 16'(jumps[k] - 1);
      second = first + 16'($urandom_range(1, 0));
      points.push_back(span_check_point(first));
      if (unmapped >= 0 && $urandom_range(3, 0) == 0)
        points.push_back(shot_point(unmapped, 16'($urandom), 1'($urandom)));
      points.push_back(span_check_point(second));
      span_pairs++;
      next = second + 16'd1;

      // the first rounds of the new window, between the pairs
      newest = next - 16'd1;
      repeat ($urandom_range(6, 0)) begin
        points.push_back(span_check_point(next + 16'($urandom_range(2, 0))));
        if (round_diff(points[$][55:40], newest) > 0) newest = points[$][55:40];
      end
      next = newest + 16'd1;
    end
  endfunction

  task automatic resync_span_trial(input bit spaced);
    logic [63:0] points[$];
    logic [15:0] start, next;
    logic [31:0] skipped, discarded;
    int unmapped;

    reset_block();
    start = 16'($urandom);
    bring_up($urandom_range(12, 2), $urandom_range(2, 0), $urandom_range(600, 200),
             $urandom_range(16, 1), start, 64'($urandom), 0, 0.0);
    unmapped = unmapped_channel();
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkAlways);
    span_pairs = 0;
    next = start;

    repeat ($urandom_range(4, 2)) begin
      span_rounds(points, next, $urandom_range(4, 0));
      span_chain(points, next, unmapped);
      span_rounds(points, next, $urandom_range(3, 0));
      if (spaced) begin
        push_points(points);
        u_source.wait_idle();
        wait_cycles($urandom_range(cfg_timeout + 100, 60));
      end
    end
    span_rounds(points, next, 2);
    push_points(points);
    finish_run();

    if (next_round != next)
      fail($sformatf("frames end before round %0d, the last round sent is %0d", next_round,
                     next - 16'd1));
    span_counter(ZqCntResync, span_pairs);
    span_counter(ZqCntOutOfRange, 2 * span_pairs);
    if (spaced) span_counter(ZqCntDiscarded, 0);
    reg_read(ZqRegCounterBase + 4 * ZqCntSkippedRounds, skipped);
    reg_read(ZqRegCounterBase + 4 * ZqCntDiscarded, discarded);
    $display("%s", $sformatf({"resync span: %0d checks, chains %s, %0d resynchronisations, ",
                              "%0d rounds skipped, %0d records discarded, %0d frames"},
                             check_count, spaced ? "apart" : "back to back", span_pairs,
                             skipped, discarded, frame_tally));
  endtask

  task automatic test_resync_span_random();
    int trials = int'(plusarg_or("trials", 6));
    for (int k = 0; k < trials; k++) resync_span_trial(k % 2 == 0);
  endtask

  // RESYNCHRONISATIONS THAT ADD UP TO 2^16 ROUNDS
  // A new window starts in the slot of its first skipped round, so after
  // skips of 2^16 rounds in all the new round 3 has the number and the slot of
  // the round 3 that the first skip abandoned. A record of the abandoned round
  // 3, accepted just before the first pair, reaches that slot after the new
  // round 3 has been handed over and before the new round's own records. It
  // is written there and must stay hidden behind the new round's arrival mask,
  // and it is neither counted nor discarded. Each trial starts from reset with
  // ROUND_START 0, TIMEOUT 300 and DEPTH 16, and sends one point per clock.
  typedef enum {
    WrapPlain,         // three skips, decoder ready
    WrapOneLate,       // a LATE point between the abandoned record and the first pair
    WrapTwoLate,
    WrapThreeChecks,
    WrapTwoAbandoned,  // round 4 abandoned too, and the new round 4 without channel A
    WrapNeverReady,    // decoder not ready until 600 cycles after the last point
    WrapLongStall,     // decoder low for 1,000 cycles from the first point
    WrapShortStall,    // decoder low for 40 cycles, so it returns in the middle
    WrapTight          // two skips of 32,768 rounds, the pairs back to back
  } wrap_case_e;

  function automatic void wrap_points(ref span_point_t plan[$], input int round,
                                      input int checks[$], input zq_status_e status = ZqStNormal);
    foreach (checks[i]) plan.push_back(span_point(checks[i], round, status));
  endfunction

  task automatic resync_wrap_trial(input wrap_case_e mode);
    /* verilator no_inline_task */
    span_point_t plan[$];
    logic [63:0] points[$];
    int all[$];
    int lates, pairs, frames_expected;
    logic [15:0] last_round;
    tb_frame frame;

    reset_block();
    bring_up(mode == WrapThreeChecks ? 3 : 2, 0, 300, 16, 16'd0, 64'($urandom), 2, 0.0);
    for (int i = 0; i < check_count; i++) all.push_back(i);
    u_source.gap_percent = 0;
    wide_skips.delete();
    fb_log.delete();
    keep_fb_log = 1;

    // rounds 0 to 2 whole, then one record of round 3
    for (int r = 0; r <= 2; r++) wrap_points(plan, r, all);
    wrap_points(plan, 3, '{check_count - 1});
    if (mode == WrapTwoAbandoned) wrap_points(plan, 4, '{0});
    lates = (mode == WrapOneLate) ? 1 : (mode == WrapTwoLate) ? 2 : 0;
    for (int k = 0; k < lates; k++) plan.push_back(span_point(k, 1 - k, ZqStLate));

    // the pairs
    if (mode == WrapTight) begin
      // each second entry 32,767 rounds past the window base
      wrap_points(plan, 32769, '{0}, ZqStOutOfRange);
      wrap_points(plan, 32770, '{1}, ZqStOutOfRange);
      wide_skip(16'd3, 16'd32770);
      wrap_points(plan, 2, '{1, 0}, ZqStOutOfRange);
      wide_skip(16'd32771, 16'd2);
    end else begin
      wrap_points(plan, 21848, '{0, 1}, ZqStOutOfRange);
      wide_skip(16'd3, 16'd21848);
      wrap_points(plan, 43694, '{1, 0}, ZqStOutOfRange);
      wide_skip(16'd21849, 16'd43694);
      wrap_points(plan, 2, '{0, 1}, ZqStOutOfRange);
      wide_skip(16'd43695, 16'd2);
    end
    pairs = wide_skips.size();

    // the new rounds
    wrap_points(plan, 3, all);
    if (mode == WrapTwoAbandoned) begin
      wrap_points(plan, 4, '{1});
      wrap_points(plan, 5, all);
    end else begin
      wrap_points(plan, 4, all);
    end
    last_round = (mode == WrapTwoAbandoned) ? 16'd5 : 16'd4;

    // decoder
    case (mode)
      WrapNeverReady: u_sink.set_mode(SinkNever);
      WrapLongStall, WrapShortStall: begin
        u_sink.stall_cycles = (mode == WrapLongStall) ? 1000 : 40;
        u_sink.run_high = 1'b1;
        u_sink.set_mode(SinkStall);
      end
      default: u_sink.set_mode(SinkAlways);
    endcase

    foreach (plan[k]) points.push_back(shot_point(check_channel[plan[k].check], 16'(plan[k].round),
                                                  1'b0));
    push_points(points);
    if (mode == WrapNeverReady) begin
      u_source.wait_idle();
      wait_cycles(600);
      if (frames.size() != 0) fail($sformatf("%0d frames past a decoder never ready", frames.size()));
      u_sink.set_mode(SinkAlways);
    end
    finish_run();

    span_check_plan(plan);

    // rounds 0 to 2, the skipped ranges, then the new rounds with round 3 erased
    wide_expect_gaps(16'd2, 16'd3);
    if (wide_skips.size() != 0)
      fail($sformatf("%0d skipped ranges named by no gap frame", wide_skips.size()));
    frames_expected = int'(last_round) + 1;
    if (frames.size() != frames_expected + gap_frame_tally || gap_frame_tally == 0 ||
        gap_frame_tally > pairs)
      fail($sformatf("%0d frames of which %0d gap frames, expected %0d frames and 1 to %0d gaps",
                     frames.size(), gap_frame_tally, frames_expected, pairs));
    for (int r = 0; r <= int'(last_round); r++) begin
      frame = frame_of(16'(r));
      if (frame == null) fail($sformatf("no frame for round %0d", r));
      else if (frame.kind != ZqFrameDetector)
        fail($sformatf("round %0d left as kind %0d", r, frame.kind));
    end
    expect_all_erased(16'd3, "first frame after the gap frames");

    // The new round 4 has no record of channel A, so the abandoned one must not show.
    if (mode == WrapTwoAbandoned) begin
      frame = frame_of(16'd4);
      if (frame != null && frame.entries.size() != 0 && frame.entries[0] != 16'h0100)
        fail($sformatf("round 4 detector 0 is 0x%04h, expected a timeout erasure",
                       frame.entries[0]));
    end

    span_counter(ZqCntResync, pairs);
    span_counter(ZqCntSkippedRounds, 65536);
    span_counter(ZqCntOutOfRange, 2 * pairs);
    span_counter(ZqCntLate, lates);
    span_counter(ZqCntDuplicate, 0);
    span_counter(ZqCntUnmapped, 0);
    span_counter(ZqCntExtra, 0);
    span_counter(ZqCntTimeout, (mode == WrapTwoAbandoned) ? 1 : 0);
    span_counter(ZqCntFrames, frames_expected);
    span_counter(ZqCntGapFrames, gap_frame_tally);
    span_counter(ZqCntDroppedRounds, 0);
    span_counter(ZqCntDiscarded, 0);
    keep_fb_log = 0;
    $display("resync wrap %s: %0d checks, %0d frames, %0d gap frames", mode.name(), check_count,
             frame_tally, gap_frame_tally);
  endtask

  // +wrap_case=N runs the Nth trial alone.
  task automatic test_resync_wrap();
    /* verilator no_inline_task */
    int only = -1;
    void'($value$plusargs("wrap_case=%d", only));
    for (int m = WrapPlain; m <= WrapTight; m++)
      if (only < 0 || only == m) resync_wrap_trial(wrap_case_e'(m));
  endtask

  // RANDOM CHAINS THAT ADD UP TO 2^16 ROUNDS
  // Whole rounds alternate with chains of two to four resynchronisations whose
  // jumps add up to exactly 2^16 rounds, or to 2^17 in four jumps of 32,768.
  // Every round that a pair abandons is left short of its expected set, so the
  // window base at each pair is known and each chain ends on the number and
  // the slot of the first round it abandoned. Records of the abandoned rounds
  // come as late as they can before their pair, and the new window's first
  // records right after it, with LATE, DUPLICATE and UNMAPPED points between.
  // Points flow at one per clock into a ready or bursty decoder. Every status
  // is planned, and the counters follow from what was sent. Records of
  // abandoned rounds that reach the round buffer while 2^16 or more rounds are
  // in flight may be discarded, which the model bounds.
  typedef struct {
    logic [63:0] data;
    zq_status_e status;
  } wrap_point_t;

  int wrap_pairs;
  longint wrap_skipped;
  int wrap_whole;

  function automatic wrap_point_t wrap_point(input logic [63:0] data, input zq_status_e status);
    wrap_point_t point;
    point.data = data;
    point.status = status;
    return point;
  endfunction

  function automatic void wrap_whole_rounds(ref wrap_point_t plan[$], inout logic [15:0] base,
                                            input int count);
    logic [63:0] batch[$];
    for (int r = 0; r < count; r++) begin
      batch.delete();
      round_points(base, $urandom_range(9, 0) == 0, batch);
      foreach (batch[k]) plan.push_back(wrap_point(batch[k], ZqStNormal));
      base++;
      wrap_whole++;
    end
  endfunction

  // Points ahead of a pair: some checks of up to three rounds from base on, and strays before
  // or after them. The last whole round must be handed over by the cycle in which the pair is
  // measured, so after whole rounds at least one point comes ahead of the pair.
  function automatic void wrap_before_pair(ref wrap_point_t plan[$], input logic [15:0] base,
                                           input int unmapped, input bit after_whole);
    wrap_point_t held[$];
    wrap_point_t ahead[$];
    wrap_point_t behind[$];
    wrap_point_t stray;
    int checks[$];

    // Rounds the pair abandons, none of them whole, the first one last. Its
    // slot is the one that the round after the chain takes.
    if (check_count > 1)
      for (int r = 2; r >= 0; r--) begin
        if ($urandom_range(2, 0) == 0) continue;
        checks.delete();
        for (int i = 0; i < check_count; i++) checks.push_back(i);
        checks.shuffle();
        repeat ($urandom_range((check_count > 4) ? 3 : check_count - 1, 1))
          held.push_back(wrap_point(shot_point(check_channel[checks.pop_front()], base + 16'(r),
                                               1'b0), ZqStNormal));
      end

    // strays, a DUPLICATE only after the record it repeats
    repeat ($urandom_range(2, 0)) begin
      case ($urandom_range(2, 0))
        0: stray = wrap_point(span_check_point(base - 16'($urandom_range(40, 3))), ZqStLate);
        1: begin
          if (held.size() == 0) continue;
          stray = held[$urandom_range(held.size() - 1, 0)];
          stray = wrap_point(shot_point(int'(stray.data[39:32]), stray.data[55:40], 1'b0),
                             ZqStDuplicate);
        end
        default: begin
          if (unmapped < 0) continue;
          stray = wrap_point(shot_point(unmapped, 16'($urandom), 1'($urandom)), ZqStUnmapped);
        end
      endcase
      if (stray.status != ZqStDuplicate && $urandom_range(1, 0) == 0) ahead.push_back(stray);
      else behind.push_back(stray);
    end
    if (after_whole && held.size() + ahead.size() + behind.size() == 0)
      ahead.push_back(wrap_point(span_check_point(base - 16'($urandom_range(40, 3))), ZqStLate));

    foreach (ahead[k]) plan.push_back(ahead[k]);
    foreach (held[k]) plan.push_back(held[k]);
    foreach (behind[k]) plan.push_back(behind[k]);
  endfunction

  function automatic void wrap_chain(ref wrap_point_t plan[$], inout logic [15:0] base,
                                     input int unmapped, input bit after_whole);
    int jumps[$];
    int total;
    logic [15:0] far;
    total = ($urandom_range(4, 0) == 0) ? 131072 : 65536;
    span_jumps((total > 65536) ? 4 : $urandom_range(4, 2), total, jumps, 34, 32768);
    foreach (jumps[k]) begin
      wrap_before_pair(plan, base, unmapped, after_whole && k == 0);
      far = base + 16'(jumps[k] - 1);
      plan.push_back(wrap_point(span_check_point(far - 16'($urandom_range(1, 0))),
                                ZqStOutOfRange));
      if (unmapped >= 0 && $urandom_range(3, 0) == 0)
        plan.push_back(wrap_point(shot_point(unmapped, 16'($urandom), 1'($urandom)),
                                  ZqStUnmapped));
      plan.push_back(wrap_point(span_check_point(far), ZqStOutOfRange));
      base = far + 16'd1;
      wrap_pairs++;
      wrap_skipped += longint'(jumps[k]);
    end
  endfunction

  task automatic resync_wrap_random_trial();
    /* verilator no_inline_task */
    wrap_point_t plan[$];
    logic [63:0] points[$];
    longint tally[8];
    logic [15:0] start, base;
    logic [31:0] dropped, discarded;
    int unmapped, whole;
    bit bursty;
    string decoder;

    reset_block();
    start = 16'($urandom);
    bring_up($urandom_range(12, 1), $urandom_range(2, 0), $urandom_range(600, 300),
             $urandom_range(16, 1), start, 64'($urandom), 0, 0.0);
    unmapped = unmapped_channel();
    u_source.gap_percent = 0;
    bursty = 1'($urandom_range(1, 0));
    if (bursty) begin
      u_sink.max_on = $urandom_range(64, 4);
      u_sink.max_off = $urandom_range(300, 4);
      u_sink.set_mode(SinkBursts);
      decoder = "bursty";
    end else begin
      u_sink.set_mode(SinkAlways);
      decoder = "ready";
    end
    wrap_pairs = 0;
    wrap_skipped = 0;
    wrap_whole = 0;
    fb_log.delete();
    keep_fb_log = 1;

    // whole rounds open the next window at once after each chain
    base = start;
    whole = $urandom_range(3, 0);
    repeat ($urandom_range(3, 1)) begin
      wrap_whole_rounds(plan, base, whole);
      wrap_chain(plan, base, unmapped, whole > 0);
      whole = $urandom_range(3, 1);
    end
    wrap_whole_rounds(plan, base, whole);
    foreach (plan[k]) points.push_back(plan[k].data);
    push_points(points);
    finish_run();

    // one record a clock, each with its planned status
    foreach (tally[s]) tally[s] = 0;
    foreach (plan[k]) tally[plan[k].status]++;
    span_check_clocks(plan.size());
    foreach (fb_log[k]) begin
      if (k >= plan.size()) break;
      if (fb_log[k].record.status != plan[k].status)
        fail($sformatf("point %0d (channel %0d round %0d): status %0d, expected %0d", k,
                       fb_log[k].record.channel, fb_log[k].record.round, fb_log[k].record.status,
                       plan[k].status));
    end

    if (next_round != base)
      fail($sformatf("frames end before round %0d, the last round sent is %0d", next_round,
                     base - 16'd1));
    span_counter(ZqCntResync, wrap_pairs);
    span_counter(ZqCntSkippedRounds, wrap_skipped);
    span_counter(ZqCntOutOfRange, 2 * wrap_pairs);
    span_counter(ZqCntLate, tally[ZqStLate]);
    span_counter(ZqCntDuplicate, tally[ZqStDuplicate]);
    span_counter(ZqCntUnmapped, tally[ZqStUnmapped]);
    span_counter(ZqCntExtra, 0);
    span_counter(ZqCntTimeout, 0);
    reg_read(ZqRegCounterBase + 4 * ZqCntDroppedRounds, dropped);
    reg_read(ZqRegCounterBase + 4 * ZqCntDiscarded, discarded);
    span_counter(ZqCntFrames, wrap_whole - longint'(dropped));
    if (!bursty && dropped != 0) fail($sformatf("%0d rounds dropped with a ready decoder", dropped));
    keep_fb_log = 0;
    $display("%s", $sformatf({"resync wrap: %0d checks, decoder %s, %0d resynchronisations, ",
                              "%0d rounds skipped, %0d frames, %0d rounds dropped, ",
                              "%0d records discarded"},
                             check_count, decoder, wrap_pairs, wrap_skipped,
                             frame_tally, dropped, discarded));
  endtask

  task automatic test_resync_wrap_random();
    int trials = int'(plusarg_or("trials", 6));
    for (int k = 0; k < trials; k++) resync_wrap_random_trial();
  endtask
