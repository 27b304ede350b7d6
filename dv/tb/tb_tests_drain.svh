  // ENABLE CLEARED IN MID-STREAM
  // Points are offered on every clock while the CTRL write that clears
  // ENABLE is made, with the write at a new phase of the stream in each
  // trial. tready must be high in the cycle the write is accepted, and no
  // point may be accepted after the cycle of its response. The response is
  // taken in its first cycle, because b_ready is already high then.
  task automatic test_disable_stream();
    /* verilator no_inline_task */
    logic [15:0] start;
    logic [63:0] points[$];
    logic [1:0] resp;
    longint unsigned answered;
    int unsigned trials = 12;
    int unsigned low_cycles = 0;

    reset_block();
    start = 16'($urandom);
    bring_up(4, 1, 400, 16, start, 64'($urandom), 2, 0.0);
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkAlways);
    for (int trial = 0; trial < trials; trial++) begin
      for (int r = 0; r < 40; r++) round_points(start + 16'(r), r % 8 == 7, points);
      foreach (points[k]) u_source.push(points[k]);
      points.delete();
      wait_cycles($urandom_range(40, 2) + trial);

      // the write, with tready checked in its acceptance cycle
      u_axil.max_delay = 0;
      fork
        u_axil.write(ZqRegCtrl, 32'h0, resp);
        begin
          @(u_axil.write_accepted);
          must_accept = 0;
          if (!point_rsp.tready)
            fail($sformatf("tready low in cycle %0d, where the write clearing ENABLE is accepted",
                           u_axil.accept_cycle));
        end
      join
      answered = u_axil.response_cycle;
      u_axil.max_delay = 3;
      if (resp != ZqRespOkay) fail($sformatf("CTRL write clearing ENABLE answered %0d", resp));
      if (!u_source.busy()) fail("the stream ended before the write clearing ENABLE");

      // no acceptance after the response
      repeat (64) begin
        @(posedge clk);
        if (point_req.tvalid && point_rsp.tready)
          fail($sformatf("point accepted in cycle %0d, after the response in cycle %0d", cycle,
                         answered));
        else if (point_rsp.tready)
          fail($sformatf("tready high in cycle %0d with ENABLE clear", cycle));
        else low_cycles++;
      end
      may_accept = 0;

      // drained, then a restart at a new round start; the point left on the
      // input is the first one accepted after it
      wait_drained();
      u_source.flush();
      wait_output_empty();
      start += 16'($urandom_range(2000, 100));
      set_static(cfg_timeout, cfg_depth, start);
      restart_enable();
    end

    send_rounds(start, 3);
    finish_run();
    $display("disable stream: %0d trials, tready low in %0d checked cycles", trials, low_cycles);
    expect_activity(trials * 2 + 12, 3);
  endtask

  // DRAINED WHILE ROUNDS ARE HELD, WAITING OR IN THE OUTPUT
  // 1. A round held open by its timer keeps DRAINED low after ENABLE is
  //    cleared. Static writes are refused and counted then, values out of
  //    range and RESTART are refused and not counted, and a refused RESTART
  //    with CLEAR_COUNTERS clears nothing. Once drained, a map collision is
  //    refused and not counted.
  // 2. Frames in the output FIFO behind a stalled decoder do not hold
  //    DRAINED off, and a static write is then accepted.
  // 3. Rounds that wait in the assembler behind a full output do.
  task automatic test_drain_status();
    /* verilator no_inline_task */
    logic [15:0] start;
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] refused_before;
    logic [31:0] counts_before;
    longint unsigned opened;
    longint unsigned count;
    longint unsigned beats_before;
    longint unsigned drained_read;
    int unmapped;
    int counted;
    int polls;

    reset_block();
    start = 16'($urandom);
    bring_up(2, 0, 3000, 16, start, 64'($urandom), 2, 0.0);
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkAlways);
    unmapped = unmapped_channel();
    counts_before = zqm_map_counts();

    // 1. round start + 3 open, one check short
    send_rounds(start, 3);
    u_source.wait_idle();
    wait_cycles(60);
    @(negedge clk);
    count = u_source.accepted + 1;
    u_source.push(shot_point(check_channel[0], start + 16'd3, 1'b0));
    wait_accepted(count, opened);
    wait_cycles(40);
    disable_block();

    reg_read(ZqRegCounterBase + 4 * ZqCntRefused, refused_before);
    counted = 0;
    reg_write(ZqRegDepth, 32'd5, ZqRespSlverr);
    reg_write(ZqRegRoundStart, 32'(start + 16'd100), ZqRespSlverr);
    reg_write(ZqRegTimeout, 32'd500, ZqRespSlverr);
    reg_write(ZqRegMapBase + 16'(4 * unmapped), map_entry(ZqRoleCheck, 0, 7), ZqRespSlverr);
    counted += 4;
    reg_write(ZqRegTimeout, 32'd0, ZqRespSlverr);
    reg_write(ZqRegDepth, 32'd17, ZqRespSlverr);
    reg_write(ZqRegCtrl, 32'h2, ZqRespSlverr);
    reg_write(ZqRegCtrl, 32'h6, ZqRespSlverr);
    refused_min += counted;
    refused_max += counted;
    reg_read(ZqRegCounterBase + 4 * ZqCntRefused, value);
    if (value != refused_before + 32'(counted))
      fail($sformatf("CNT_REFUSED %0d after %0d counted refusals while a round is held, %0d before",
                     value, counted, refused_before));
    if (u_axil.read_accept_cycle + 2 >= opened + cfg_timeout)
      fail("the refusals outran the round's timer");
    reg_expect(ZqRegDepth, 32'd16);
    reg_expect(ZqRegRoundStart, 32'(start));
    reg_expect(ZqRegTimeout, 32'd3000);
    reg_expect(ZqRegMapBase + 16'(4 * unmapped), 32'd0);
    reg_expect(ZqRegMapCounts, counts_before);

    // DRAINED stays low until the timer has expired, whatever the polls show after
    polls = 0;
    do begin
      read_status(status);
      polls++;
      if (status[0]) fail($sformatf("STATUS 0x%08h: ENABLED after the write clearing it", status));
      if (status[1] && u_axil.read_accept_cycle + 2 < opened + cfg_timeout)
        fail($sformatf("DRAINED read in cycle %0d, the round opened in cycle %0d is held to %0d",
                       u_axil.read_accept_cycle, opened, opened + cfg_timeout));
    end while (!status[1] && cycle < opened + cfg_timeout + 2000);
    if (!status[1]) fail("not drained 2000 cycles after the round's timer");
    drained_read = u_axil.read_accept_cycle;
    $display("drain status: DRAINED seen in cycle %0d after %0d polls, round opened in cycle %0d",
             drained_read, polls, opened);

    // drained: the collision is checked now, and not counted
    reg_read(ZqRegCounterBase + 4 * ZqCntRefused, refused_before);
    reg_write(ZqRegMapBase + 16'(4 * unmapped), map_entry(ZqRoleCheck, 0, 7), ZqRespSlverr);
    reg_expect(ZqRegCounterBase + 4 * ZqCntRefused, refused_before);
    reg_expect(ZqRegMapBase + 16'(4 * unmapped), 32'd0);
    // The read shows cycle R + 2, by which the held round's one-beat frame has
    // entered the empty output, so the decoder takes it by R + 4.
    wait_output_empty();
    if (frame_of(start + 16'd3) == null) fail("no frame for the held round");
    else if (frame_of(start + 16'd3).end_cycle > drained_read + 4)
      fail($sformatf("frame of the held round taken in cycle %0d, DRAINED read in cycle %0d",
                     frame_of(start + 16'd3).end_cycle, drained_read));

    // 2. forty one-beat frames in the output, decoder stalled
    restart_enable(0);
    u_sink.set_mode(SinkNever);
    beats_before = u_sink.beats;
    send_rounds(start + 16'd4, 40);
    u_source.wait_idle();
    wait_cycles(200);
    disable_block();
    wait_drained(5000);
    if (!det_req.tvalid) fail("drained with no frame waiting in the output");
    if (u_sink.beats != beats_before) fail("the stalled decoder took a beat");
    set_static(2000, 16, start + 16'd500);

    // 3. 98 more rounds: the output holds 128 one-beat frames, the others wait
    restart_enable(0);
    send_rounds(start + 16'd44, 98);
    u_source.wait_idle();
    wait_cycles(200);
    disable_block();
    reg_read(ZqRegCounterBase + 4 * ZqCntRefused, refused_before);
    for (int k = 0; k < 20; k++) begin
      read_status(status);
      if (status[1])
        fail($sformatf("DRAINED read in cycle %0d with rounds waiting behind a full output",
                       u_axil.read_accept_cycle));
      wait_cycles($urandom_range(100, 0));
    end
    reg_write(ZqRegDepth, 32'd4, ZqRespSlverr);
    refused_min++;
    refused_max++;
    reg_expect(ZqRegCounterBase + 4 * ZqCntRefused, refused_before + 32'd1);
    if (u_sink.beats != beats_before) fail("the stalled decoder took a beat");
    u_sink.set_mode(SinkAlways);
    wait_drained();
    wait_output_empty();
    if (gap_frame_tally != 0) fail($sformatf("%0d gap frames: a waiting round was dropped",
                                              gap_frame_tally));
    if (frame_tally != 4 + 40 + 98)
      fail($sformatf("%0d frames, %0d rounds sent", frame_tally, 4 + 40 + 98));

    restart_enable();
    send_rounds(start + 16'd500, 3);
    finish_run();
    expect_activity(2 * (3 + 40 + 98 + 3) + 1, 4 + 40 + 98 + 3);
  endtask

  // RESTART AND A PENDING OUT_OF_RANGE ENTRY
  // An out-of-range entry is left pending when the block drains. After the
  // restart, an entry for the next round must not complete a pair with it.
  // Two such entries back to back then do resynchronise.
  task automatic test_restart_oor();
    /* verilator no_inline_task */
    logic [15:0] start;
    logic [15:0] pending_round;

    reset_block();
    start = 16'($urandom);
    bring_up(3, 0, 2000, 16, start, 64'($urandom), 2, 0.0);
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkAlways);
    send_rounds(start, 2);
    pending_round = start + 16'd102;
    u_source.push(shot_point(check_channel[0], pending_round, 1'b0));
    drain();
    reg_expect(ZqRegCounterBase + 4 * ZqCntOutOfRange, 32'd1);

    set_static(cfg_timeout, cfg_depth, pending_round - 16'd40);
    restart_enable();
    u_source.push(shot_point(check_channel[1], pending_round + 16'd1, 1'b0));
    u_source.wait_idle();
    wait_cycles(60);
    reg_expect(ZqRegCounterBase + 4 * ZqCntOutOfRange, 32'd2);
    reg_expect(ZqRegCounterBase + 4 * ZqCntResync, 32'd0);
    reg_expect(ZqRegWindow, 32'(pending_round - 16'd40), 32'hffff);

    // rounds from ROUND_START clear the pending entry, then a pair resynchronises
    send_rounds(pending_round - 16'd40, 3);
    u_source.push(shot_point(check_channel[0], pending_round + 16'd200, 1'b0));
    u_source.push(shot_point(check_channel[1], pending_round + 16'd201, 1'b0));
    u_source.wait_idle();
    wait_cycles(60);
    reg_expect(ZqRegCounterBase + 4 * ZqCntResync, 32'd1);
    reg_expect(ZqRegWindow, 32'(pending_round + 16'd202), 32'hffff);
    send_rounds(pending_round + 16'd202, 2);
    finish_run();
    for (logic [15:0] round = pending_round - 16'd40; round != pending_round - 16'd37; round++)
      if (frame_of(round) == null)
        fail($sformatf("no frame for round %0d after the restart", round));
    if (gap_frame_tally != 1) fail($sformatf("%0d gap frames, expected 1", gap_frame_tally));
    expect_activity(3 * 7 + 4, 7);
  endtask

  // RESTART WITH FRAMES IN THE OUTPUT
  // DRAINED lets a restart in while frames of the run still wait in the
  // output FIFO behind a stalled decoder. They must leave whole and in order,
  // and the new run's frames follow them from ROUND_START, the first with
  // every detector erased.
  task automatic test_restart_output();
    /* verilator no_inline_task */
    logic [15:0] start;
    logic [15:0] again;
    longint unsigned beats_before;

    reset_block();
    start = 16'($urandom);
    bring_up(2, 0, 2000, 16, start, 64'($urandom), 2, 0.0);
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkNever);
    beats_before = u_sink.beats;
    send_rounds(start, 40);
    u_source.wait_idle();
    wait_cycles(200);
    disable_block();
    wait_drained(5000);
    if (!det_req.tvalid || u_sink.beats != beats_before)
      fail("drained with no frame waiting in the output");

    again = start + 16'd1000;
    set_static(cfg_timeout, cfg_depth, again);
    frames_before_restart = 40;
    restart_enable();
    send_rounds(again, 10);
    u_source.wait_idle();
    wait_cycles(200);
    u_sink.set_mode(SinkAlways);
    finish_run();

    if (frames_before_restart != 0)
      fail($sformatf("%0d frames of the first run never left", frames_before_restart));
    for (int r = 0; r < 40; r++)
      if (frame_of(start + 16'(r)) == null)
        fail($sformatf("no frame for round %0d, queued at the restart", start + 16'(r)));
    for (int r = 0; r < 10; r++)
      if (frame_of(again + 16'(r)) == null)
        fail($sformatf("no frame for round %0d after the restart", again + 16'(r)));
    expect_none_erased(start + 16'd39, "last frame queued at the restart");
    expect_all_erased(again, "first frame after the restart");
    expect_none_erased(again + 16'd1, "second frame after the restart");
    if (gap_frame_tally != 0) fail($sformatf("%0d gap frames", gap_frame_tally));
    expect_activity(2 * 50, 50);
  endtask

  // SWAP THAT COMPLETES AT ONCE, BESIDE UNMAPPED RECORDS
  // With no round opened since the restart and only UNMAPPED records, which
  // read no bank, a swap completes in the cycle its request takes effect.
  // CNT_SWAPS counts it from A + 6 for a SWAP write accepted in cycle A, the
  // first cycle with the new bank active, so the request takes effect in
  // A + 5. A record takes its bank three cycles after its point's acceptance,
  // and in A + 5 that is still the old bank, so points accepted up to A + 2
  // report the old bank and later ones the new bank.
  task automatic test_swap_effect();
    /* verilator no_inline_task */
    logic [15:0] start;
    logic [15:0] r_swap;
    logic [1:0] resp;
    logic [31:0] status;
    logic [63:0] points[$];
    longint unsigned accepted_at;
    longint unsigned first;
    int old_bank, new_bank, expected;
    int channel;
    int unsigned trials = 10;
    int unsigned old_records = 0, new_records = 0;

    reset_block();
    start = 16'($urandom);
    bring_up(2, 0, 1000, 16, start, 64'($urandom), 2, 0.0);
    keep_fb_log = 1;
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkAlways);
    channel = unmapped_channel();
    for (int trial = 0; trial < trials; trial++) begin
      load_generated(64'($urandom), 2, 0.0);
      fb_log.delete();
      for (int k = 0; k < 120; k++)
        points.push_back(make_point(channel, start + 16'($urandom_range(300, 0)) - 16'd150,
                                    1'($urandom), $urandom_range(65535, 0) - 32768,
                                    $urandom_range(65535, 0) - 32768, $urandom_range(3, 0)));
      first = u_source.accepted;
      foreach (points[k]) u_source.push(points[k]);
      points.delete();
      wait_cycles($urandom_range(30, 10) + trial);

      old_bank = swap_bank;
      u_axil.max_delay = 0;
      request_swap(resp, r_swap);
      u_axil.max_delay = 3;
      accepted_at = u_axil.accept_cycle;
      new_bank = swap_bank;
      if (resp != ZqRespOkay) fail($sformatf("swap %0d refused", trial));
      if (r_swap != start) fail($sformatf("R_SWAP %0d with no round opened, window base %0d",
                                          r_swap, start));
      read_status(status);
      if (status[2] || int'(status[3]) != new_bank)
        fail($sformatf("STATUS 0x%08h after a swap that completes at once", status));
      reg_expect(ZqRegCounterBase + 4 * ZqCntSwaps, 32'(swap_tally));
      u_source.wait_idle();
      wait_cycles(40);

      // banks by acceptance cycle
      $display("swap effect: trial %0d, SWAP write accepted in cycle %0d, answered in cycle %0d",
               trial, accepted_at, u_axil.response_cycle);
      foreach (fb_log[n]) begin
        if (fb_log[n].record.status != ZqStUnmapped) begin
          fail($sformatf("record of status %0d on a disabled channel", fb_log[n].record.status));
          continue;
        end
        expected = (fb_log[n].accepted + 3 <= accepted_at + 5) ? old_bank : new_bank;
        if (expected == old_bank) old_records++;
        else new_records++;
        if (int'(fb_log[n].record.bank) != expected)
          fail($sformatf({"swap %0d accepted in cycle %0d: UNMAPPED point accepted in cycle %0d ",
                          "on bank %0d, expected %0d"}, trial, accepted_at, fb_log[n].accepted,
                         fb_log[n].record.bank, expected));
      end
      if (u_source.accepted - first != 120) fail("stream cut short");

      // a drained block and a restart, so that no round is opened
      disable_block();
      wait_drained();
      start += 16'($urandom_range(1000, 1));
      set_static(cfg_timeout, cfg_depth, start);
      restart_enable();
    end
    send_rounds(start, 3);
    finish_run();
    $display("swap effect: %0d trials, %0d records on the old bank, %0d on the new", trials,
             old_records, new_records);
    if (old_records < trials * 5 || new_records < trials * 5)
      fail($sformatf("%0d records on the old bank and %0d on the new", old_records, new_records));
    expect_activity(trials * 120, 3);
  endtask
