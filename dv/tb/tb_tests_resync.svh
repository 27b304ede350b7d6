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
    if (fb_log.size() != plan.size())
      fail($sformatf("%0d records, %0d points sent", fb_log.size(), plan.size()));
    foreach (fb_log[k]) begin
      if (k >= plan.size()) break;
      if (k > 0 && fb_log[k].accepted != fb_log[0].accepted + 64'(k))
        fail($sformatf("point %0d accepted in cycle %0d, not on the clock after point %0d", k,
                       fb_log[k].accepted, k - 1));
      if (fb_log[k].record.round != plan[k].round || fb_log[k].record.status != plan[k].status)
        fail($sformatf("point %0d: round %0d status %0d, expected round %0d status %0d", k,
                       fb_log[k].record.round, fb_log[k].record.status, plan[k].round,
                       plan[k].status));
    end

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

  // Jumps of 40 to 32,000 rounds that add up to total.
  function automatic void span_jumps(input int resyncs, input int total, ref int jumps[$]);
    int left, lowest, highest;
    left = total;
    jumps.delete();
    for (int k = 0; k < resyncs - 1; k++) begin
      lowest = left - 32000 * (resyncs - 1 - k);
      highest = left - 40 * (resyncs - 1 - k);
      if (lowest < 40) lowest = 40;
      if (highest > 32000) highest = 32000;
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
