  // RESYNCHRONISATIONS SPANNING 2^16 ROUNDS
  // Frames of 64 checks fill the output FIFO behind a stalled decoder, so the
  // next round W waits at the head. Resynchronisations of about 2^15 rounds
  // each then carry the newest handover 2^16 rounds or more past W, which
  // wraps the kept range of the specification, and a final round handed over
  // there must keep its records. Its number stays clear of the rounds in the
  // FIFO, whose frames have not left yet. The model checks every frame, gap
  // frame and counter, and the test checks the gap frames and the counters
  // against the ranges it sent.
  typedef struct {
    logic [15:0] first;
    logic [15:0] last;
    int rounds;
  } wide_range_t;

  wide_range_t wide_skips[$];
  int wide_resyncs;

  // The skipped range from first to last, expected in the gap frames.
  function automatic void wide_skip(input logic [15:0] first, input logic [15:0] last);
    wide_range_t range;
    range.first = first;
    range.last = last;
    range.rounds = int'(16'(last - first)) + 1;
    wide_skips.push_back(range);
  endfunction

  // Two entries for round far on consecutive cycles, queued behind the points before them.
  function automatic void wide_pair(ref logic [63:0] points[$], input logic [15:0] base,
                                    input logic [15:0] far);
    points.push_back(shot_point(check_channel[0], far, 1'b0));
    points.push_back(shot_point(check_channel[1], far, 1'b0));
    wide_skip(base, far);
    wide_resyncs++;
  endfunction

  function automatic void wide_expect_waiting(input logic [15:0] head, input string when);
`ifdef ZQ_NETLIST
    // The next round to emit is read inside the core, which a netlist does not keep.
    fail($sformatf("next round to emit %s is not readable in a netlist", when));
`else
    if (dut.u_core.emit_round != head)
      fail($sformatf("next round to emit %0d %s, expected %0d waiting at the head",
                     dut.u_core.emit_round, when, head));
`endif
  endfunction

  // The gap frames between the frames of rounds earlier and later name the skipped ranges
  // between them, whole ones, with the count saturated.
  function automatic void wide_expect_gaps(input logic [15:0] earlier, input logic [15:0] later);
    int at = -1;
    int total;
    logic [15:0] next;
    foreach (frames[f])
      if (frames[f].kind != ZqFrameGap && frames[f].round == earlier) at = f;
    if (at < 0) begin
      fail($sformatf("no frame for round %0d", earlier));
      return;
    end
    next = earlier + 16'd1;
    for (int f = at + 1; f < frames.size() && frames[f].kind == ZqFrameGap; f++) begin
      total = 0;
      if (frames[f].round != next)
        fail($sformatf("gap frame from round %0d, expected %0d", frames[f].round, next));
      while (wide_skips.size() != 0 && wide_skips[0].first == next) begin
        total += wide_skips[0].rounds;
        next = wide_skips[0].last + 16'd1;
        void'(wide_skips.pop_front());
        if (frames[f].last == next - 16'd1) break;
      end
      if (frames[f].last != next - 16'd1 || frames[f].rounds != (total < 65535 ? total : 65535))
        fail($sformatf("gap frame %0d to %0d counts %0d, expected %0d to %0d counting %0d",
                       frames[f].round, frames[f].last, frames[f].rounds, frames[f].round,
                       next - 16'd1, total < 65535 ? total : 65535));
    end
    if (next != later)
      fail($sformatf("gap frames after round %0d end before round %0d, not %0d", earlier, next,
                     later));
    if (frame_of(later) == null) fail($sformatf("no frame for round %0d", later));
  endfunction

  // Reads a counter and compares it with the value the test sent for.
  task automatic wide_counter(input int index, input longint expected);
    /* verilator no_inline_task */
    logic [31:0] value;
    reg_read(ZqRegCounterBase + 16'(4 * index), value);
    if (value != 32'(expected))
      fail($sformatf("CNT_%s %0d, expected %0d", counter_name(index), value, expected));
  endtask

  // One trial from reset, with frames of 64 checks and 4 data channels. The output FIFO is full
  // and round W waits at the head.
  //   WideHead: three ranges of 65,599 rounds in all lead to a final round 65,600 past W.
  //   WideOlder: a final round takes its points just after a first range of 2^15 rounds, and
  //     four more ranges of 98,400 rounds in all follow it on consecutive cycles while its
  //     records are still on their way, then one more round.
  typedef enum {
    WideHead,
    WideOlder
  } wide_mode_e;

  task automatic wide_trial(input wide_mode_e mode);
    /* verilator no_inline_task */
    int fill;
    int spans[4] = '{32700, 32700, 32700, 300};
    logic [15:0] start, head, base, round, newest;
    logic [63:0] points[$];
    longint skipped;
    int frames_expected;

    reset_block();
    start = 16'($urandom);
    bring_up(64, 4, 4000, 16, start, 64'($urandom), 2, 0.0);
    wide_skips.delete();
    wide_resyncs = 0;
    u_source.gap_percent = 0;

    // output FIFO full, the next round waiting
    u_sink.set_mode(SinkNever);
    fill = ZqCfgIq.out_fifo_depth / ((check_count + 5) / 4);
    send_rounds(start, fill + 1);
    u_source.wait_idle();
    wait_cycles(300);
    head = start + 16'(fill);
    wide_expect_waiting(head, "before the resynchronisations");

    base = head + 16'd1;
    wide_pair(points, base, base + 16'd32767);
    base += 16'd32768;
    if (mode == WideOlder) begin
      // its data points last, so that the late records include them
      round = base;
      for (int i = 0; i < check_count; i++)
        points.push_back(shot_point(check_channel[i], round, 1'b1));
      for (int d = 0; d < data_count; d++)
        points.push_back(shot_point(data_channel[d], round, 1'b1));
      base++;
      foreach (spans[k]) begin
        wide_pair(points, base, base + 16'(spans[k] - 1));
        base += 16'(spans[k]);
      end
      newest = base;
      round_points(newest, 1'b0, points);
      frames_expected = fill + 3;
    end else begin
      wide_pair(points, base, base + 16'd32767);
      base += 16'd32768;
      wide_pair(points, base, head + 16'(65599));
      push_points(points);
      u_source.wait_idle();
      wait_cycles(60);
      round = head + 16'(65600);
      newest = round;
      round_points(round, 1'b1, points);
      frames_expected = fill + 2;
    end
    push_points(points);
    u_source.wait_idle();
    wait_cycles(300);
    wide_expect_waiting(head, "after the last handover");

    // the decoder returns
    u_sink.set_mode(SinkAlways);
    finish_run();

    for (int r = 0; r <= fill; r++)
      if (frame_of(start + 16'(r)) == null) fail($sformatf("no frame for round %0d", start + r));
    skipped = 0;
    foreach (wide_skips[k]) skipped += longint'(wide_skips[k].rounds);
    wide_expect_gaps(head, round);
    if (mode == WideOlder) wide_expect_gaps(round, newest);
    if (wide_skips.size() != 0)
      fail($sformatf("%0d skipped ranges named by no gap frame", wide_skips.size()));
    if (frame_of(round) != null && frame_of(round).kind != ZqFrameFinal)
      fail($sformatf("round %0d left as kind %0d, not as a final frame", round,
                     frame_of(round).kind));

    wide_counter(ZqCntResync, wide_resyncs);
    wide_counter(ZqCntSkippedRounds, skipped);
    wide_counter(ZqCntOutOfRange, 2 * wide_resyncs);
    wide_counter(ZqCntDroppedRounds, 0);
    wide_counter(ZqCntDiscarded, 0);
    wide_counter(ZqCntFrames, frames_expected);
    expect_activity(longint'((fill + 1) * check_count + 2 * wide_resyncs), fill + 3);
  endtask

  task automatic test_wide_resync();
    /* verilator no_inline_task */
    wide_trial(WideHead);
    wide_trial(WideOlder);
  endtask
