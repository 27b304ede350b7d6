  // RESYNCHRONISATIONS SPANNING 2^16 ROUNDS
  // Frames of 32 checks fill the output FIFO behind a stalled decoder, so
  // round W waits at the head. A far pair skips 2^15 rounds, round R follows
  // with a long window on feedline 0, and a second far pair skips 2^15 rounds
  // more while that window runs. The newest handover then lies 65,537 rounds
  // past W, which wraps the kept range, and the records of R that reach the
  // assembler after that must still complete it. Round R + 32769 follows, and
  // the decoder returns.
  function automatic void wide_expect_waiting(input int head, input string when);
`ifdef ZQ_NETLIST
    // The next round to emit is read inside the core, which a netlist does not keep.
    env_fail($sformatf("test: next round to emit %s is not readable in a netlist", when));
`else
    if (dut.u_core.emit_round != 16'(head))
      env_fail($sformatf("test: next round to emit %0d %s, expected %0d waiting at the head",
                         dut.u_core.emit_round, when, 16'(head)));
`endif
  endfunction

  task automatic wide_far_pair(input int f, input int round);
    /* verilator no_inline_task */
    window_after(f, 0, 8'hff, round, 1'b0, $urandom_range(2, 0));
    window_after(f, 0, 8'hff, round, 1'b0, $urandom_range(2, 0));
  endtask

  task automatic test_adc_wide_resync();
    zq_adc_setup_t setup;
    int first, fill, head, older, newest, seen;
    logic [31:0] value;
    longint unsigned pair_done, last_record;
    setup = env_default_setup();
    all_checks(setup);
    set_window(setup, 0, 4, 200, $urandom_range(7, 0));
    for (int f = 1; f < Feedlines; f++) set_window(setup, f, 4, 60, $urandom_range(7, 0));
    setup.timeout = timeout_for(setup, 400);
    begin_run(setup);
    first = int'(cur.round_start);

    // output FIFO full, the next round waiting
    env_set_tready(SinkNever);
    fill = ZqCfgAdc.out_fifo_depth / ((check_count() + 5) / 4);
    for (int k = 0; k <= fill; k++) begin
      send_round(first + k, 1'b0, $urandom_range(8, 0));
      pace();
    end
    env_wait_accepted(-1);
    wait_cycles(600);
    head = first + fill;
    wide_expect_waiting(head, "behind the stalled decoder");

    // a range of 2^15 rounds, round R, and 2^15 rounds more while its window runs
    wide_far_pair(1, head + 32768);
    env_wait_accepted(1);
    wait_cycles(40);
    older = head + 32769;
    send_round(older, 1'b0);
    env_wait_accepted(-1);
    wide_far_pair(1, older + 32768);
    env_wait_accepted(1);
    pair_done = env_last_accept(1);
    wait_cycles(600);
    newest = older + 32769;
    send_round(newest, 1'b0);
    env_wait_accepted(-1);
    wait_cycles(600);
    wide_expect_waiting(head, "after the last handover");

    // the case needs records of R after the second skip report
    last_record = 0;
    seen = 0;
    foreach (env_fb_log[k])
      if (env_fb_log[k].rec.round == 16'(older) && env_fb_log[k].rec.status == ZqStNormal) begin
        seen++;
        if (env_fb_log[k].cycle > last_record) last_record = env_fb_log[k].cycle;
      end
    expect_equal($sformatf("NORMAL records of round %0d", 16'(older)), seen, Channels);
    if (last_record < pair_done + 40)
      env_fail($sformatf("test: last record of round %0d in cycle %0d, not after the far pair of cycle %0d",
                         16'(older), last_record, pair_done));

    // the decoder returns
    env_set_tready(SinkAlways);
    drain_all(20_000);
    expect_placed();
    expect_round_order(16'(first), 16'(newest + 1));
    expect_equal("feedback records", longint'(all_records()), longint'(planned_records));
    seen = 0;
    foreach (env_frame_log[k]) begin
      if (env_frame_log[k].kind != ZqFrameGap) continue;
      if (env_frame_log[k].rounds != 32768)
        env_fail($sformatf("test: gap frame %0d to %0d counts %0d rounds, expected 32768",
                           env_frame_log[k].round, env_frame_log[k].last,
                           env_frame_log[k].rounds));
      seen++;
    end
    expect_equal("gap frames", seen, 2);
    counter_value(ZqCntSkippedRounds, value);
    expect_equal("CNT_SKIPPED_ROUNDS", longint'(value), 65536);
    counter_value(ZqCntResync, value);
    expect_equal("CNT_RESYNC", longint'(value), 2);
    counter_value(ZqCntDiscarded, value);
    expect_equal("CNT_DISCARDED", longint'(value), 0);
    env_check_counters();
  endtask
