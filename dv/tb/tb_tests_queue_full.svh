  // QUEUE-FULL DROP BEHIND A STALLED DECODER
  // With one check every frame is one beat. The decoder is held off while
  // the output FIFO fills and one round more is left waiting. Resynchronisations
  // and single rounds then alternate, so the queue holds a round, a skipped
  // range, a round and so on. At 31 entries 16 rounds wait, which is not more
  // than DEPTH (16), so only the queue-full rule can drop a round there. The
  // test keeps its own copy of the queue to predict every drop and the one gap
  // frame that names them with the skipped ranges, and the model checks that
  // no round was emitted after the queue surely held 31 entries from it.
  typedef struct {
    bit skip;
    logic [15:0] first;
    logic [15:0] last;
  } queue_entry_t;

  queue_entry_t full_queue[$];
  int full_dropped;
  int full_gap_rounds;
  logic [15:0] full_gap_first;
  logic [15:0] full_gap_last;

  // Adds an entry behind the stalled decoder and applies the queue-full rule.
  // A skipped range at the head leaves at once into the pending gap.
  function automatic void queue_push(input bit skip, input logic [15:0] first,
                                     input logic [15:0] last);
    queue_entry_t entry;
    entry.skip = skip;
    entry.first = first;
    entry.last = last;
    full_queue.push_back(entry);
    if (full_queue.size() < 31) return;
    if (full_queue[0].skip) begin
      fail("test: skipped range at the head of a full queue");
      return;
    end
    if (full_gap_rounds == 0) full_gap_first = full_queue[0].first;
    do begin
      entry = full_queue.pop_front();
      full_gap_last = entry.last;
      full_gap_rounds += int'(entry.last - entry.first) + 1;
      if (!entry.skip) full_dropped++;
    end while (full_queue.size() != 0 && full_queue[0].skip);
  endfunction

  function automatic int queue_rounds_waiting();
    int rounds = 0;
    foreach (full_queue[k]) rounds += int'(!full_queue[k].skip);
    return rounds;
  endfunction

  task automatic test_queue_full();
    int resyncs;
    int jump = 41;
    int fill;
    logic [15:0] start;
    logic [15:0] base;
    logic [15:0] far;
    logic [63:0] points[$];
    logic [31:0] value;
    longint checked, slack;
    int gaps;
    queue_entry_t entry;
    queue_entry_t expected[$];
    int expected_rounds[$];

    reset_block();
    start = 16'($urandom);
    bring_up(1, 0, 3000, 16, start, 64'($urandom), 2, 0.0);
    resyncs = int'(plusarg_or("resyncs", 30));
    full_queue.delete();
    full_dropped = 0;
    full_gap_rounds = 0;

    // output FIFO full, one round waiting
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkNever);
    fill = ZqCfgIq.out_fifo_depth / ((check_count + 5) / 4);
    send_rounds(start, fill + 1);
    u_source.wait_idle();
    wait_cycles(300);
    queue_push(1'b0, start + 16'(fill), start + 16'(fill));
    base = start + 16'(fill + 1);

    // skipped ranges and rounds in turn
    for (int k = 0; k < resyncs; k++) begin
      far = base + 16'(jump - 1);
      points.push_back(shot_point(check_channel[0], far, 1'b0));
      points.push_back(shot_point(check_channel[0], far, 1'b0));
      push_points(points);
      u_source.wait_idle();
      wait_cycles(60);
      queue_push(1'b1, base, far);
      base = far + 16'd1;

      send_rounds(base, 1);
      u_source.wait_idle();
      wait_cycles(60);
      queue_push(1'b0, base, base);
      base++;
      if (queue_rounds_waiting() > 16)
        fail($sformatf("test: %0d rounds waiting, more than DEPTH", queue_rounds_waiting()));
    end
    if (full_dropped == 0) fail("test: the queue never filled");

    // the decoder returns
    wait_cycles(300);
    u_sink.set_mode(SinkAlways);
    finish_run();

    // one gap frame for the drops and the skipped ranges merged while the decoder
    // stalled, then one for each skipped range left in the queue
    entry.skip = 1'b1;
    entry.first = full_gap_first;
    entry.last = full_gap_last;
    expected.push_back(entry);
    expected_rounds.push_back(full_gap_rounds);
    foreach (full_queue[k])
      if (full_queue[k].skip) begin
        expected.push_back(full_queue[k]);
        expected_rounds.push_back(int'(full_queue[k].last - full_queue[k].first) + 1);
      end
    gaps = 0;
    foreach (frames[f]) begin
      if (frames[f].kind != ZqFrameGap) continue;
      if (gaps >= expected.size()) begin
        fail($sformatf("gap frame %0d to %0d beyond the %0d expected", frames[f].round,
                       frames[f].last, expected.size()));
      end else if (frames[f].round != expected[gaps].first ||
                   frames[f].last != expected[gaps].last ||
                   frames[f].rounds != expected_rounds[gaps])
        fail($sformatf("gap frame %0d names %0d to %0d (%0d rounds), expected %0d to %0d (%0d)",
                       gaps, frames[f].round, frames[f].last, frames[f].rounds,
                       expected[gaps].first, expected[gaps].last, expected_rounds[gaps]));
      gaps++;
    end
    if (gaps != expected.size())
      fail($sformatf("%0d gap frames, expected %0d", gaps, expected.size()));

    // frames of the rounds in the FIFO and of those left waiting
    for (int r = 0; r < fill; r++)
      if (frame_of(start + 16'(r)) == null) fail($sformatf("no frame for round %0d", start + r));
    foreach (full_queue[k])
      if (!full_queue[k].skip && frame_of(full_queue[k].first) == null)
        fail($sformatf("no frame for waiting round %0d", full_queue[k].first));
    if (full_queue.size() != 0 && !full_queue[0].skip)
      expect_all_erased(full_queue[0].first, "first frame after the gap frame");

    // counters
    reg_read(ZqRegCounterBase + 4 * ZqCntDroppedRounds, value);
    if (value != 32'(full_dropped))
      fail($sformatf("CNT_DROPPED_ROUNDS %0d, expected %0d", value, full_dropped));
    reg_read(ZqRegCounterBase + 4 * ZqCntSkippedRounds, value);
    if (value != 32'(resyncs * jump))
      fail($sformatf("CNT_SKIPPED_ROUNDS %0d, expected %0d", value, resyncs * jump));
    reg_read(ZqRegCounterBase + 4 * ZqCntResync, value);
    if (value != 32'(resyncs)) fail($sformatf("CNT_RESYNC %0d, expected %0d", value, resyncs));
    reg_read(ZqRegCounterBase + 4 * ZqCntOutOfRange, value);
    if (value != 32'(2 * resyncs))
      fail($sformatf("CNT_OUT_OF_RANGE %0d, expected %0d", value, 2 * resyncs));
    reg_read(ZqRegCounterBase + 4 * ZqCntGapFrames, value);
    if (value != 32'(expected.size()))
      fail($sformatf("CNT_GAP_FRAMES %0d, expected %0d", value, expected.size()));

    zqm_queue_summary(checked, slack);
    $display("queue-full rule: %0d drops predicted, %0d emitted rounds checked, margin %0d",
             full_dropped, checked, slack);
    if (checked < longint'(fill)) fail($sformatf("model checked only %0d emitted rounds", checked));
    expect_activity(longint'(fill + 1 + 3 * resyncs), fill + 1);
  endtask
