  // SILENT FEEDLINE AND A 15-ROUND JUMP
  // Every channel is a check. One feedline sends nothing for 16 rounds while
  // the other three go on, so those rounds close by timeout with eight
  // erasures each. Then every feedline jumps 15 rounds ahead, which opens 14
  // rounds that no record reaches. With DEPTH 16 and the decoder ready, every
  // round of the run leaves as a frame.
  task automatic test_adc_silent_feedline();
    zq_adc_setup_t setup;
    logic [31:0] value;
    int silent, round, first, timeouts;
    setup = env_default_setup();
    all_checks(setup);
    setup.timeout = 400;
    begin_run(setup);
    env_set_tready(SinkAlways);
    silent = $urandom_range(Feedlines - 1, 0);
    first = int'(cur.round_start);
    round = first;
    timeouts = 0;
    for (int pass = 0; pass < 2; pass++) begin
      repeat (8) begin
        send_round(round++, 1'b0, $urandom_range(20, 0));
        pace();
      end
      repeat (16) begin
        send_round(round++, 1'b0, $urandom_range(20, 0), 4'hf & ~(1 << silent));
        timeouts += Tones;
        pace();
      end
      repeat (8) begin
        send_round(round++, 1'b0, $urandom_range(20, 0));
        pace();
      end
      round += 14;
      timeouts += 14 * Channels;
      repeat (8) begin
        send_round(round++, 1'b0, $urandom_range(20, 0),
                   (pass == 0) ? 4'hf : 4'hf & ~(1 << ((silent + 1) % Feedlines)));
        if (pass == 1) timeouts += Tones;
        pace();
      end
    end
    drain_all();
    expect_placed();
    expect_equal("feedback records", longint'(all_records()), longint'(planned_records));
    expect_equal("frames", longint'(env_frames), round - first);
    expect_equal("gap frames", longint'(env_gap_frames), 0);
    expect_round_order(16'(first), 16'(round));
    counter_value(ZqCntTimeout, value);
    expect_equal("CNT_TIMEOUT", longint'(value), timeouts);
  endtask

  // STALLED DECODER BEHIND A LONG WINDOW
  // The test feedline opens a 4,800-sample window for round r; then, while
  // it runs, OVERRUN triggers of that feedline and short windows on the
  // others complete rounds r + 1 onwards, so they wait behind round r, whose
  // records come 1,200 cycles later. The decoder is stalled through three
  // such heads, so the output fills and rounds are dropped. DEPTH is 1, then
  // 4. In a last phase only the test feedline's tones are checks, so OVERRUN
  // triggers complete a round every eight grants and the round queue fills
  // to its limit behind round r.
  task automatic stalled_phase(input int test_f, input int extra_rounds, input bit others,
                               inout int round);
    int head;
    bit overrun_placed;
    head = round;
    for (int f = 0; f < Feedlines; f++)
      if (others || f == test_f)
        window_after(f, $urandom_range(8, 0), tone_mask(f, 1'b0), head, 1'b0,
                     $urandom_range(3, 0));
    round++;
    pace(0);
    for (int k = 0; k < extra_rounds; k++) begin
      overrun_into(test_f, 4 * (k + 2) * 8 + $urandom_range(3, 0), 8'hff, round, 1'b0,
                   $urandom_range(3, 0), overrun_placed);
      if (!overrun_placed) env_fail("test: the head window ended before the OVERRUN rounds");
      if (others)
        for (int f = 0; f < Feedlines; f++)
          if (f != test_f)
            window_after(f, $urandom_range(8, 0), tone_mask(f, 1'b0), round, 1'b0,
                         $urandom_range(3, 0));
      round++;
      pace();
    end
  endtask

  task automatic test_adc_stalled_head();
    zq_adc_setup_t setup;
    logic [1:0] resp;
    int test_f, round, first;
    int depths[2] = '{1, 4};
    setup = env_default_setup();
    all_checks(setup);
    test_f = $urandom_range(Feedlines - 1, 0);
    for (int f = 0; f < Feedlines; f++) set_window(setup, f, 4, 60, $urandom_range(7, 0));
    set_window(setup, test_f, 4, 1200, 0);
    setup.timeout = timeout_for(setup, 500);

    foreach (depths[i]) begin
      setup.depth = depths[i];
      begin_run(setup);
      first = int'(cur.round_start);
      round = first;
      // the output fills during the first two heads, then drains after the third
      env_set_tready(SinkNever);
      for (int rep = 0; rep < 3; rep++) begin
        stalled_phase(test_f, 12, 1'b1, round);
        env_wait_accepted(-1);
        wait_cycles(1400);
      end
      env_set_tready(SinkAlways);
      wait_cycles(400);
      drain_all();
      expect_placed();
      expect_round_order(16'(first), 16'(round));
      expect_equal("feedback records", longint'(all_records()), longint'(planned_records));
      env_check_counters();
    end

    // the round queue filled by OVERRUN rounds of one feedline
    checks_on(setup, test_f);
    setup.depth = 4;
    begin_run(setup);
    first = int'(cur.round_start);
    round = first;
    env_set_tready(SinkNever);
    stalled_phase(test_f, 40, 1'b0, round);
    env_wait_accepted(-1);
    wait_cycles(1400);
    env_set_tready(SinkAlways);
    drain_all();
    expect_round_order(16'(first), 16'(round));
    expect_at_least("dropped rounds in gap frames", longint'(env_gap_rounds), 1);
  endtask

  // STUCK TRIGGER
  // trig_valid of one feedline stays high for 1,000 cycles, so it offers a
  // trigger whenever ready allows, most of them OVERRUN. The other three
  // feedlines run zero-gap windows of 240 samples meanwhile. Every window
  // record keeps its exact feedback cycle, every OVERRUN record comes within
  // the bound, and every accepted trigger gives one record per tone. Then a
  // trigger with an empty mask is held for 500 cycles on another feedline,
  // and last every feedline is stuck at once.
  task automatic test_adc_stuck_trigger();
    zq_adc_setup_t setup;
    longint unsigned accepted, records;
    int stuck, round, first;
    setup = env_default_setup();
    all_checks(setup);
    for (int f = 0; f < Feedlines; f++) set_window(setup, f, 4, 60, $urandom_range(31, 0));
    setup.timeout = 300;
    begin_run(setup);
    stuck = $urandom_range(Feedlines - 1, 0);
    first = int'(cur.round_start);
    round = first;
    env_flood(stuck, 1000, $urandom_range(3, 0), 8'hff, first, 1'b0, $urandom_range(3, 0));
    for (int k = 0; k < 20; k++) begin
      for (int f = 0; f < Feedlines; f++)
        if (f != stuck) window_after(f, 0, 8'hff, round, 1'b0, $urandom_range(3, 0));
      round++;
      pace();
    end
    drain_all();
    expect_equal("window feedback latency", env_max_window_latency, ZqAdcFbLatency);
    expect_at_most("OVERRUN feedback latency", env_max_overrun_latency, ZqOverrunFbBound);
    for (int f = 0; f < Feedlines; f++)
      expect_equal($sformatf("records of feedline %0d", f), longint'(env_fb_records[f]),
                   8 * longint'(env_accepted[f]));
    expect_at_least("OVERRUN triggers of the stuck feedline", longint'(env_overruns[stuck]), 50);
    expect_equal("OVERRUN records", longint'(env_status_count[ZqStOverrun]),
                 8 * longint'(env_overruns[stuck]));

    // With an empty tone mask nothing is queued in the expander, so a stuck
    // trigger is taken on every one of its cycles and gives no record.
    stuck = (stuck + 1) % Feedlines;
    accepted = env_accepted[stuck];
    records = env_fb_records[stuck];
    env_enable(1);
    env_flood(stuck, 500, $urandom_range(3, 0), 0, round, 1'b0, 0);
    for (int k = 0; k < 10; k++) begin
      for (int f = 0; f < Feedlines; f++)
        if (f != stuck) window_after(f, 0, 8'hff, round, 1'b0, $urandom_range(3, 0));
      round++;
      pace();
    end
    drain_all();
    expect_equal("triggers taken from a stuck trigger with an empty mask",
                 longint'(env_accepted[stuck] - accepted), 500);
    expect_equal("records of a stuck trigger with an empty mask",
                 longint'(env_fb_records[stuck] - records), 0);

    // every feedline stuck for 1,000 cycles, the case the OVERRUN bound allows for
    env_enable(1);
    for (int f = 0; f < Feedlines; f++)
      env_flood(f, 1000, $urandom_range(3, 0), 8'hff, round, 1'b0, $urandom_range(3, 0));
    round++;
    drain_all();
    expect_equal("window feedback latency", env_max_window_latency, ZqAdcFbLatency);
    expect_at_most("OVERRUN feedback latency", env_max_overrun_latency, ZqOverrunFbBound);
    for (int f = 0; f < Feedlines; f++)
      expect_equal($sformatf("records of feedline %0d", f), longint'(env_fb_records[f]),
                   8 * (longint'(env_accepted[f]) - ((f == stuck) ? 500 : 0)));
    expect_round_order(16'(first), 16'(round));
  endtask

  // RESYNCHRONISATION AFTER AN OUTAGE
  // A few complete rounds, a silence long enough for every held round to be
  // handed over, then the feedlines resume far ahead, each with consecutive
  // rounds from its own start. Every record and frame is the model's. The
  // specification bounds the recovery: the lead entry of a feedline's second
  // far trigger resynchronises at the latest, so at least one
  // resynchronisation is counted and no trigger from a feedline's third on
  // gives an OUT_OF_RANGE record. A feedline 32 or more rounds beyond the
  // others can stay out of range while their in-range entries clear its
  // pending entry, so in such a phase (close = 0) one feedline that recovers
  // is enough.
  task automatic resync_phase(input string name, input int start[Feedlines],
                              input int count[Feedlines], input bit close, inout int round);
    int rounds_of[Feedlines][$];
    bit stuck[Feedlines];
    int from, most, base, recovered;
    env_frame_entry_t last_frame;
    logic [31:0] resyncs_before, resyncs_after;
    repeat (4) begin
      send_round(round++, 1'b0, $urandom_range(16, 0));
      pace();
    end
    env_wait_accepted(-1);
    wait_cycles(int'(cur.timeout) + 400);
    counter_value(ZqCntResync, resyncs_before);
    from = env_fb_log.size();
    base = round + 500;
    most = 0;
    foreach (count[f]) if (count[f] > most) most = count[f];
    for (int k = 0; k < most; k++) begin
      for (int f = 0; f < Feedlines; f++) begin
        if (k >= count[f]) continue;
        window_after(f, $urandom_range(12, 0), tone_mask(f, 1'b0), base + start[f] + k, 1'b0,
                     $urandom_range(3, 0));
        rounds_of[f].push_back(base + start[f] + k);
      end
      pace();
    end
    env_wait_accepted(-1);
    wait_cycles(int'(cur.timeout) + 400);
    counter_value(ZqCntResync, resyncs_after);
    expect_at_least($sformatf("resynchronisations in phase %s", name), longint'(resyncs_after - resyncs_before), 1);
    foreach (stuck[f]) stuck[f] = 0;
    for (int k = from; k < env_fb_log.size(); k++) begin
      int f = env_fb_log[k].f;
      if (env_fb_log[k].rec.status != ZqStOutOfRange) continue;
      for (int n = 2; n < rounds_of[f].size(); n++)
        if (16'(rounds_of[f][n]) == env_fb_log[k].rec.round) begin
          if (close && !stuck[f])
            env_fail($sformatf("test: phase %s, feedline %0d: trigger %0d after the outage (round %0d) still out of range",
                               name, f, n, env_fb_log[k].rec.round));
          stuck[f] = 1;
        end
    end
    recovered = 0;
    foreach (stuck[f]) if (!stuck[f] && rounds_of[f].size() > 2) recovered++;
    expect_at_least($sformatf("feedlines in range from their third trigger in phase %s", name),
                    recovered, 1);

    // the next rounds follow the last one that left as a frame
    last_frame = env_frame_log[$];
    round = int'(last_frame.last) + 1;
  endtask

  task automatic test_adc_resync();
    zq_adc_setup_t setup;
    int round, first;
    int start[Feedlines];
    int count[Feedlines];
    setup = env_default_setup();
    all_checks(setup);
    for (int f = 0; f < Feedlines; f++) set_window(setup, f, 4, 60 + 8 * f, $urandom_range(31, 0));
    setup.timeout = 600;
    begin_run(setup);
    env_set_tready(SinkAlways);
    first = int'(cur.round_start);
    round = first;

    // two rounds apart
    start = '{0, 2, 0, 2};
    count = '{12, 12, 12, 12};
    resync_phase("500 and 502", start, count, 1, round);

    // three rounds apart
    start = '{3, 0, 3, 0};
    resync_phase("500 and 503", start, count, 1, round);

    // a hundred rounds apart: one pair resynchronises, and the other feedlines
    // give LATE records or stay out of range
    start = '{0, 0, 100, 100};
    resync_phase("500 and 600", start, count, 0, round);

    // all four at one round
    start = '{0, 0, 0, 0};
    resync_phase("all at 500", start, count, 1, round);

    // one feedline sends a single far trigger and goes silent
    count[$urandom_range(Feedlines - 1, 0)] = 1;
    resync_phase("one single far trigger", start, count, 1, round);

    // the silent feedline's single trigger far beyond the others
    foreach (count[f]) if (count[f] == 1) start[f] = 40;
    resync_phase("one single far trigger ahead", start, count, 1, round);

    repeat (4) begin
      send_round(round++, 1'b0, $urandom_range(16, 0));
      pace();
    end
    drain_all();
    expect_placed();
    expect_equal("feedback records", longint'(all_records()), longint'(planned_records));
    expect_round_order(16'(first), 16'(round));
  endtask

  // FEEDLINES OUT OF STEP
  // After an outage three feedlines resume and resynchronise, then the test
  // feedline joins them offset rounds away: 40 behind gives LATE lead
  // entries, 40 ahead OUT_OF_RANGE ones that the others' in-range entries
  // keep from pairing. Every OUT_OF_STEP read is held by the model to the
  // specification's timing, so the bit must show from 8 cycles after the
  // 16th stray lead entry's grant and not before it. A W1C write clears the
  // bit and the count, and a firmware restart brings the feedline back.
  task automatic out_of_step_read(output logic [31:0] value);
    reg_read(RegOutOfStep, value);
    model_errors(zqma_out_of_step_read(u_axil.read_accept_cycle, value), "OUT_OF_STEP");
  endtask

  task automatic out_of_step_clear(input int mask);
    reg_write(RegOutOfStep, 32'(mask));
    zqma_out_of_step_clear(mask, u_axil.accept_cycle, u_axil.response_cycle);
  endtask

  // One window on every feedline, the test feedline's offset rounds away,
  // then an OUT_OF_STEP read.
  task automatic out_of_step_windows(input int test_f, input int offset, input int count,
                                     inout int round, output logic [31:0] value);
    for (int k = 0; k < count; k++) begin
      // A test feedline ahead of the window has each window accepted between
      // those of the others. Two of its far lead entries with no in-range
      // entry between them would pair and resynchronise the block to its
      // rounds, and the others would then be out of step.
      if (offset > 0) begin
        for (int f = 0; f < Feedlines; f++)
          if (f != test_f)
            window_after(f, $urandom_range(12, 0), tone_mask(f, 1'b0), round, 1'b0,
                         $urandom_range(3, 0));
        env_wait_accepted(-1);
        window_after(test_f, $urandom_range(12, 0), tone_mask(test_f, 1'b0), round + offset,
                     1'b0, $urandom_range(3, 0));
        env_wait_accepted(-1);
      end else begin
        for (int f = 0; f < Feedlines; f++)
          window_after(f, $urandom_range(12, 0), tone_mask(f, 1'b0),
                       (f == test_f) ? round + offset : round, 1'b0, $urandom_range(3, 0));
      end
      round++;
      pace();
      out_of_step_read(value);
      if ((value & ~(32'h1 << test_f)) != 0)
        env_fail($sformatf("test: OUT_OF_STEP 0x%08h names a feedline in step", value));
    end
    env_wait_accepted(-1);
    wait_cycles(200);
    out_of_step_read(value);
  endtask

  task automatic out_of_step_phase(input string name, input int test_f, input int offset,
                                   inout int round);
    logic [31:0] value, resyncs, timeouts_before, timeouts_after;
    logic [1:0] resp;
    int from, stray, normal;
    repeat (4) begin
      send_round(round++, 1'b0, $urandom_range(16, 0));
      pace();
    end
    env_wait_accepted(-1);
    wait_cycles(int'(cur.timeout) + 400);
    out_of_step_read(value);
    expect_equal({name, ": OUT_OF_STEP before the outage"}, longint'(value), 0);

    // the other three resume 500 rounds on and resynchronise
    round += 500;
    counter_value(ZqCntResync, resyncs);
    for (int k = 0; k < 3; k++) begin
      for (int f = 0; f < Feedlines; f++)
        if (f != test_f)
          window_after(f, $urandom_range(12, 0), tone_mask(f, 1'b0), round, 1'b0,
                       $urandom_range(3, 0));
      round++;
      pace();
    end
    env_wait_accepted(-1);
    wait_cycles(120);
    counter_value(ZqCntResync, value);
    expect_equal({name, ": resynchronisations of the others"}, longint'(value - resyncs), 1);

    // the test feedline joins them offset rounds away
    from = env_fb_log.size();
    out_of_step_windows(test_f, offset, 20, round, value);
    expect_equal({name, ": OUT_OF_STEP after 20 stray triggers"}, longint'(value),
                 longint'(1 << test_f));
    stray = 0;
    for (int k = from; k < env_fb_log.size(); k++)
      if (env_fb_log[k].f == test_f && int'(env_fb_log[k].rec.channel) == Tones * test_f &&
          env_fb_log[k].rec.status == (offset < 0 ? ZqStLate : ZqStOutOfRange))
        stray++;
    expect_equal({name, ": stray lead records of the test feedline"}, stray, 20);

    // a write of 0 changes nothing, a write of 1 clears the bit and the count
    reg_write(RegOutOfStep, 32'h0);
    out_of_step_read(value);
    expect_equal({name, ": OUT_OF_STEP after a write of 0"}, longint'(value),
                 longint'(1 << test_f));
    out_of_step_clear(1 << test_f);
    out_of_step_read(value);
    expect_equal({name, ": OUT_OF_STEP after the clear"}, longint'(value), 0);
    out_of_step_windows(test_f, offset, OutOfStepLeads - 1, round, value);
    expect_equal({name, ": OUT_OF_STEP after 15 more stray triggers"}, longint'(value), 0);
    out_of_step_windows(test_f, offset, 2, round, value);
    expect_equal({name, ": OUT_OF_STEP after 17 more stray triggers"}, longint'(value),
                 longint'(1 << test_f));

    // firmware restart: disable, drained, ROUND_START, RESTART, clear, enable
    drain_all();
    cur.round_start = 16'($urandom);
    env_set_static(cur.timeout, cur.depth, cur.round_start, resp);
    if (resp != ZqRespOkay) env_fail({"test: ", name, ": ROUND_START refused when drained"});
    env_restart();
    out_of_step_read(value);
    expect_equal({name, ": OUT_OF_STEP after the restart"}, longint'(value),
                 longint'(1 << test_f));
    out_of_step_clear(1 << test_f);
    out_of_step_read(value);
    expect_equal({name, ": OUT_OF_STEP cleared after the restart"}, longint'(value), 0);
    env_enable(1);

    // every feedline back in the frames
    round = int'(cur.round_start);
    from = env_fb_log.size();
    counter_value(ZqCntTimeout, timeouts_before);
    repeat (6) begin
      send_round(round++, 1'b0, $urandom_range(16, 0));
      pace();
    end
    env_wait_accepted(-1);
    wait_cycles(300);
    normal = 0;
    for (int k = from; k < env_fb_log.size(); k++)
      if (env_fb_log[k].f == test_f && env_fb_log[k].rec.status == ZqStNormal &&
          !env_fb_log[k].rec.erasure)
        normal++;
    expect_equal({name, ": classified NORMAL records of the test feedline after the restart"},
                 normal, 6 * Tones);
    counter_value(ZqCntTimeout, timeouts_after);
    expect_equal({name, ": timeout erasures after the restart"},
                 longint'(timeouts_after - timeouts_before), 0);
    out_of_step_read(value);
    expect_equal({name, ": OUT_OF_STEP after the restart's rounds"}, longint'(value), 0);
  endtask

  task automatic test_adc_out_of_step();
    zq_adc_setup_t setup;
    int round, first, behind, ahead;
    setup = env_default_setup();
    all_checks(setup);
    for (int f = 0; f < Feedlines; f++) set_window(setup, f, 4, 60 + 8 * f, $urandom_range(31, 0));
    setup.timeout = 600;
    begin_run(setup);
    env_set_tready(SinkAlways);
    first = int'(cur.round_start);
    round = first;
    behind = $urandom_range(Feedlines - 1, 0);
    ahead = (behind + $urandom_range(Feedlines - 1, 1)) % Feedlines;
    out_of_step_phase("40 behind", behind, -40, round);
    out_of_step_phase("40 ahead", ahead, 40, round);
    drain_all();
    expect_placed();
    expect_equal("feedback records", longint'(all_records()), longint'(planned_records));
  endtask
