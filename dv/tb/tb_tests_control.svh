  // DATA QUBIT IN A REGULAR ROUND
  task automatic test_data_in_regular();
    logic [15:0] start;
    logic [63:0] points[$];
    logic [63:0] missing;
    logic [63:0] extra;
    logic [63:0] sent_cycle;
    int held;
    tb_frame frame;
    logic [31:0] value;
    zq_map_entry_t entry;
    zq_status_e expected;

    reset_block();
    start = 16'($urandom);
    bring_up(6, 2, 20000, 16, start, 64'($urandom), 2, 0.0);
    keep_fb_log = 1;
    send_rounds(start, 3);

    // round 3: a data point in place of one check
    held = $urandom_range(check_count - 1, 0);
    for (int i = 0; i < check_count; i++) begin
      if (i == held) missing = shot_point(check_channel[i], start + 16'd3, 1'b0);
      else points.push_back(shot_point(check_channel[i], start + 16'd3, 1'b0));
    end
    extra = shot_point(data_channel[0], start + 16'd3, 1'b0);
    points.insert($urandom_range(points.size(), 0), extra);
    push_points(points);
    u_source.wait_idle();
    wait_cycles(500);
    if (frame_of(start + 16'd3) != null) fail("frame sent before its missing check arrived");
    sent_cycle = cycle;
    u_source.push(missing);

    // round 4: the data point comes first
    points.push_back(shot_point(data_channel[1], start + 16'd4, 1'b0));
    round_points(start + 16'd4, 1'b0, points);
    // round 5: final, data points belong
    round_points(start + 16'd5, 1'b1, points);
    push_points(points);
    finish_run();

    frame = frame_of(start + 16'd3);
    if (frame == null) fail("no frame for the round with a data point");
    else if (frame.end_cycle <= sent_cycle) fail("frame left before its missing check");
    expect_none_erased(start + 16'd3, "the missing check arrived");
    if (frame_of(start + 16'd5) == null || frame_of(start + 16'd5).kind != ZqFrameFinal)
      fail("no final frame for the final round");
    foreach (fb_log[n]) begin
      entry = map_word[fb_log[n].point.channel];
      expected = (entry.role == ZqRoleData && !fb_log[n].point.final_round) ? ZqStExtra :
          ZqStNormal;
      if (fb_log[n].record.status != expected)
        fail($sformatf("round %0d channel %0d: status %0d, expected %0d", fb_log[n].point.round,
                       fb_log[n].point.channel, fb_log[n].record.status, expected));
    end
    reg_read(ZqRegCounterBase + 4 * ZqCntExtra, value);
    if (value != 2) fail($sformatf("CNT_EXTRA %0d, expected 2", value));
    reg_read(ZqRegCounterBase + 4 * ZqCntTimeout, value);
    if (value != 0) fail($sformatf("CNT_TIMEOUT %0d, expected 0", value));
    expect_activity(6 * 6 + 4, 6);
  endtask

  // PARAMETER WINDOW WHILE A SWAP IS PENDING
  task automatic test_shadow_read_pending();
    logic [15:0] start;
    logic [63:0] points[$];
    logic [63:0] rest[$];
    logic [15:0] r_swap;
    logic [1:0] resp;
    logic [31:0] status;
    logic [31:0] value;
    int channel;

    reset_block();
    start = 16'($urandom);
    bring_up(6, 0, 1 << 23, 16, start, 64'($urandom), 2, 0.0);
    load_generated(64'($urandom), 2, 0.0);
    send_rounds(start, 2);
    round_points(start + 16'd2, 1'b0, points);
    for (int k = 3; k < points.size(); k++) rest.push_back(points[k]);
    points = points[0:2];
    push_points(points);
    u_source.wait_idle();
    wait_cycles(40);

    request_swap(resp, r_swap);
    if (resp != ZqRespOkay) fail("swap refused");
    read_status(status);
    if (!status[2]) fail("swap not pending while its round is open");
    channel = check_channel[0];
    reg_read(ZqRegParamBase + 16'(64 * channel + 4), value, ZqRespSlverr);
    reg_write(ZqRegParamBase + 16'(64 * channel + 12), 32'hdead_beef, ZqRespSlverr);
    swap_now(ZqRespSlverr);
    reg_write(ZqRegTimeout, 32'd1000, ZqRespSlverr);
    reg_write(ZqRegMapBase + 16'(4 * unmapped_channel()), map_entry(ZqRoleData, 0, 1),
              ZqRespSlverr);
    refused_min += 4;
    refused_max += 4;
    reg_read(ZqRegCounterBase + 4 * ZqCntRefused, value);
    if (value != 5) fail($sformatf("CNT_REFUSED %0d after five refusals", value));
    read_status(status);
    if (!status[2]) fail("refused accesses ended the swap");

    push_points(rest);
    send_rounds(start + 16'd3, 3);
    wait_swap_done();
    read_status(status);
    if (status[3] != 1'b0) fail("bank 0 not active after the swap");
    check_shadow(channel);
    finish_run();
    expect_activity(6 * 6, 6);
  endtask

  // FIRST FRAMES AFTER A RESTART AND AFTER A FINAL FRAME
  task automatic test_restart_prev();
    logic [15:0] start;
    logic [15:0] again;
    logic [63:0] points[$];

    reset_block();
    start = 16'($urandom);
    bring_up(5, 2, 4096, 16, start, 64'($urandom), 2, 0.0);
    for (int r = 0; r < 7; r++) round_points(start + 16'(r), r == 4, points);
    push_points(points);
    drain();
    expect_all_erased(start, "first frame after restart");
    expect_none_erased(start + 16'd1, "second frame");
    expect_none_erased(start + 16'd4, "final frame");
    if (frame_of(start + 16'd4) == null || frame_of(start + 16'd4).kind != ZqFrameFinal)
      fail("no final frame");
    expect_all_erased(start + 16'd5, "first frame after a final frame");
    expect_none_erased(start + 16'd6, "frame after that");

    again = start + 16'($urandom_range(2000, 100));
    set_static(cfg_timeout, cfg_depth, again);
    restart_enable();
    send_rounds(again, 3);
    finish_run();
    expect_all_erased(again, "first frame after the second restart");
    expect_none_erased(again + 16'd1, "second frame after the second restart");
    expect_activity(10 * 5, 10);
  endtask

  // FINAL FRAMES WITH DATA LLRS
  task automatic test_final_frames();
    logic [15:0] start;
    logic [63:0] points[$];
    bit final_round[int];
    tb_frame frame;
    int position;
    logic [15:0] expected;
    zq_map_entry_t entry;

    reset_block();
    start = 16'($urandom);
    bring_up(6, 4, 4096, 16, start, 64'($urandom | 1), 0, 0.0);
    keep_fb_log = 1;
    for (int r = 0; r < 24; r++) begin
      final_round[r] = (r % 3 == 2) || (r == 6) || (r == 7);
      round_points(start + 16'(r), final_round[r], points);
    end
    push_points(points);
    finish_run();

    for (int r = 0; r < 24; r++) begin
      frame = frame_of(start + 16'(r));
      if (frame == null) begin
        fail($sformatf("no frame for round %0d", start + r));
        continue;
      end
      if (frame.kind != (final_round[r] ? ZqFrameFinal : ZqFrameDetector))
        fail($sformatf("round %0d: frame kind %0d", frame.round, frame.kind));
    end
    foreach (fb_log[n]) begin
      entry = map_word[fb_log[n].point.channel];
      if (entry.role != ZqRoleData) continue;
      frame = frame_of(fb_log[n].point.round);
      position = check_count + int'(entry.index);
      if (frame == null || frame.entries.size() <= position) continue;
      expected = fb_log[n].record.leak ? 16'h0300 : {8'h00, fb_log[n].record.llr};
      if (frame.entries[position] != expected)
        fail($sformatf("round %0d data %0d: entry 0x%04h, record gives 0x%04h",
                       fb_log[n].point.round, entry.index, frame.entries[position], expected));
    end
    for (int r = 1; r < 24; r++)
      if (final_round[r-1]) expect_all_erased(start + 16'(r), "after a final frame");
    expect_activity(24 * 6, 24);
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset_mid_traffic();
    logic [15:0] start;
    logic [31:0] saved_map[Channels];
    logic [63:0] points[$];
    logic [63:0] first_point;
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned beats_before;
    longint unsigned accepted_before;
    int unsigned waited = 0;
    int unsigned checks, datas;

    reset_block();
    start = 16'($urandom);
    bring_up(10, 2, 4096, 16, start, 64'($urandom), 0, 0.0);
    saved_map = map_word;
    checks = check_count;
    datas = data_count;
    u_source.gap_percent = 0;
    u_sink.ready_percent = 30;
    u_sink.set_mode(SinkRandom);
    for (int r = 0; r < 60; r++) round_points(start + 16'(r), r % 7 == 6, points);
    foreach (points[k]) u_source.push(points[k]);
    points.delete();
    while (!(frame_beat > 0 && det_req.tvalid && frames.size() >= 2 && u_source.busy())) begin
      @(posedge clk);
      if (++waited > 20000) begin
        fail("no frame partly sent while points stream");
        break;
      end
    end

    // reset in mid-cycle, then every port is used in the first cycle
    @(negedge clk);
    u_source.flush();
    u_sink.set_mode(SinkAlways);
    rst_n = 1'b0;
    may_accept = 0;
    must_accept = 0;
    repeat (5) @(posedge clk);
    clear_state();
    zqm_reset();
    first_point = shot_point(check_channel[0], 16'd0, 1'b0);
    @(negedge clk);
    rst_n = 1'b1;
    u_axil.max_delay = 0;
    beats_before = u_sink.beats;
    accepted_before = u_source.accepted;
    fork
      u_axil.read(ZqRegId, data, resp);
      u_source.push(first_point);
    join
    u_axil.max_delay = 3;
    if (resp != ZqRespOkay || data != ZqIdValue)
      fail($sformatf("first read after reset: 0x%08h response %0d", data, resp));

    // reset values
    reg_expect(ZqRegCtrl, 32'h0);
    reg_expect(ZqRegStatus, 32'h2, 32'hf);
    reg_expect(ZqRegTimeout, 32'(ZqTimeoutReset));
    reg_expect(ZqRegDepth, 32'd16);
    reg_expect(ZqRegRoundStart, 32'd0);
    reg_expect(ZqRegMapCounts, 32'd0);
    reg_expect(ZqRegWindow, 32'd0);
    for (int index = 0; index < ZqCounters; index++)
      reg_expect(ZqRegCounterBase + 16'(4 * index), 32'd0);
    for (int c = 0; c < Channels; c++)
      if (saved_map[c][31]) reg_expect(ZqRegMapBase + 16'(4 * c), 32'd0);
    wait_cycles(100);
    if (u_sink.beats != beats_before) fail("frame beats after the reset");
    if (u_source.accepted != accepted_before) fail("point accepted before ENABLE");

    // same map again, point waits at the input until ENABLE
    for (int c = 0; c < Channels; c++) if (saved_map[c][31]) write_map(c, saved_map[c]);
    if (check_count != checks || data_count != datas) fail("map not rebuilt");
    set_static(4096, 16, 16'd0);
    load_generated(64'($urandom), 0, 0.0);
    swap_now();
    restart_enable();
    for (int r = 0; r < 20; r++) round_points(16'(r), r == 19, points);
    push_points(points);
    finish_run();
    expect_activity(20 * 10, 20);
  endtask

  // REGISTER MAP
  task automatic test_registers();
    logic [31:0] data;
    logic [31:0] original;
    logic [1:0] resp;
    logic [15:0] unlisted[$] = '{16'h0034, 16'h003c, 16'h0088, 16'h00fc, 16'h011c, 16'h013c,
                                 16'h0170, 16'h03fc, 16'h0800, 16'h0ffc, 16'h3ffc};
    logic [15:0] read_only[$] = '{ZqRegId, ZqRegBuild, ZqRegStatus, ZqRegRSwap, ZqRegMapCounts,
                                  ZqRegWindow, ZqRegFbLatency, RegVersion, ZqRegCounterBase,
                                  ZqRegCounterBase + 16'h3c};
    int unsigned words[12];
    int channel_a, channel_b, unmapped;
    logic [15:0] start;

    // reset values
    reset_block();
    reg_expect(ZqRegId, ZqIdValue);
    reg_expect(ZqRegBuild, {16'(Channels), 8'(ZqCfgIq.lanes), 8'(ZqBuildIq)});
    reg_expect(RegVersion, VersionValue);
    reg_expect(ZqRegCtrl, 32'h0);
    reg_expect(ZqRegStatus, 32'h2, 32'hf);
    reg_expect(ZqRegSwap, 32'h0, 32'h1);
    reg_expect(ZqRegRoundStart, 32'h0);
    reg_expect(ZqRegTimeout, 32'(ZqTimeoutReset));
    reg_expect(ZqRegDepth, 32'd16);
    reg_expect(ZqRegMapCounts, 32'h0);
    reg_expect(ZqRegWindow, 32'h0);
    reg_read(ZqRegFbLatency, data);
    if (data[7:0] == 0 || data[7:0] > 24) fail($sformatf("FB_LATENCY %0d", data[7:0]));
    for (int index = 0; index < ZqCounters; index++)
      reg_expect(ZqRegCounterBase + 16'(4 * index), 32'h0);
    for (int c = 0; c < Channels; c++) reg_expect(ZqRegMapBase + 16'(4 * c), 32'h0);

    // unlisted addresses and read-only registers
    foreach (unlisted[k]) begin
      reg_read(unlisted[k], data, ZqRespSlverr);
      if (data != 0) fail($sformatf("unlisted 0x%04h reads 0x%08h", unlisted[k], data));
      reg_write(unlisted[k], $urandom, ZqRespSlverr);
    end
    foreach (read_only[k]) begin
      reg_read(read_only[k], original);
      reg_write(read_only[k], ~original, ZqRespSlverr);
      reg_expect(read_only[k], original);
    end

    // static registers: range, strobes and read-back
    reg_write(ZqRegTimeout, 32'd0, ZqRespSlverr);
    reg_write(ZqRegDepth, 32'd0, ZqRespSlverr);
    reg_write(ZqRegDepth, 32'd17, ZqRespSlverr);
    reg_write(ZqRegDepth, 32'd31, ZqRespSlverr);
    u_axil.write(ZqRegRoundStart, 32'h1234, resp, 4'b0011);
    if (resp != ZqRespSlverr) fail("write with a partial strobe accepted");
    refused_max += 5;
    reg_expect(ZqRegTimeout, 32'(ZqTimeoutReset));
    reg_expect(ZqRegDepth, 32'd16);
    reg_expect(ZqRegRoundStart, 32'h0);
    set_static(32'hff_ffff, 1, 16'hffff);
    set_static(1, 16, 16'h0);
    set_static(4096, 7, 16'h8001);

    // a write and a read waiting in one cycle: the write goes first
    u_axil.max_delay = 0;
    fork
      u_axil.write(ZqRegRoundStart, 32'h0000_4321, resp);
      u_axil.read(ZqRegRoundStart, data, resp);
    join
    u_axil.max_delay = 3;
    if (data != 32'h4321) fail($sformatf("read beside a write returns 0x%08h", data));
    set_static(4096, 7, 16'h4321);

    // ENABLE needs contiguous indices and at least one check
    restart_enable();
    plan_map(3, 2);
    channel_a = check_channel[2];
    write_map(channel_a, map_entry(ZqRoleCheck, 5, 0));
    restart_enable();
    write_map(channel_a, map_entry(ZqRoleCheck, 2, 0));
    channel_b = data_channel[1];
    write_map(channel_b, map_entry(ZqRoleData, 3, 0));
    restart_enable();
    write_map(channel_b, map_entry(ZqRoleData, 1, 0));
    write_map(channel_b, map_entry(ZqRoleData, 0, 0));
    refused_max += 3;
    reg_expect(ZqRegCtrl, 32'h0);
    reg_expect(ZqRegStatus, 32'h2, 32'h3);
    reg_expect(ZqRegMapCounts, zqm_map_counts());

    // parameter window staging: words 0 to 2 go with the next word 3 written
    for (int w = 0; w < 12; w++) words[w] = $urandom;
    load_params(check_channel[0], words);
    for (int w = 0; w < 3; w++) begin
      reg_write(ZqRegParamBase + 16'(64 * check_channel[1] + 4 * w), words[w] ^ 32'h0101_0101);
      zqm_write_param_window(1 - swap_bank, check_channel[1], 0, w, words[w] ^ 32'h0101_0101);
    end
    reg_write(ZqRegParamBase + 16'(64 * check_channel[2] + 16 + 12), 32'h0bad_cafe);
    zqm_write_param_window(1 - swap_bank, check_channel[2], 1, 3, 32'h0bad_cafe);
    reg_write(ZqRegParamBase + 16'(64 * check_channel[2] + 48 + 12), 32'h1, ZqRespSlverr);
    reg_read(ZqRegParamBase + 16'(64 * check_channel[2] + 48), data, ZqRespSlverr);
    refused_max += 2;
    check_shadow(check_channel[0]);
    check_shadow(check_channel[2], 3'b010);

    // swap with no round opened completes at once and records h, which
    // only a restart moves to ROUND_START
    load_generated(64'($urandom), 2, 0.0);
    swap_now();
    reg_expect(ZqRegRSwap, 32'h0, 32'hffff);
    reg_expect(ZqRegStatus, {28'd0, 1'(swap_bank), 3'b010}, 32'hf);

    // enabled: static writes, map writes and RESTART are refused
    restart_enable();
    reg_expect(ZqRegStatus, 32'h1, 32'h7);
    reg_write(ZqRegDepth, 32'd3, ZqRespSlverr);
    reg_write(ZqRegRoundStart, 32'd3, ZqRespSlverr);
    reg_write(ZqRegMapBase + 16'(4 * check_channel[0]), 32'h0, ZqRespSlverr);
    refused_min += 3;
    refused_max += 3;
    reg_write(ZqRegCtrl, 32'h3, ZqRespSlverr);
    refused_max++;
    reg_expect(ZqRegDepth, 32'd7);

    // unmapped points, counted, then the counters are cleared
    unmapped = unmapped_channel();
    for (int k = 0; k < 5; k++) u_source.push(make_point(unmapped, 16'h4321, 1'b0, k, k));
    u_source.wait_idle();
    wait_cycles(40);
    reg_expect(ZqRegCounterBase + 4 * ZqCntUnmapped, 32'd5);
    clear_counters();
    reg_expect(ZqRegCounterBase + 4 * ZqCntUnmapped, 32'd0);
    reg_expect(ZqRegCounterBase + 4 * ZqCntRefused, 32'd0);
    reg_expect(ZqRegCtrl, 32'h1);
    reg_expect(ZqRegWindow, 32'h4321_4321);

    start = 16'h4321;
    send_rounds(start, 4, 2);
    finish_run();
    expect_activity(4 * 3 + 5, 4);
  endtask
