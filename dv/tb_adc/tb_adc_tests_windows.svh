  // SMOKE
  task automatic test_adc_smoke();
    zq_adc_setup_t setup;
    int rounds;
    setup = env_default_setup();
    begin_run(setup);
    rounds = plusarg_or("rounds", 20);
    for (int r = 0; r < rounds; r++) begin
      send_round(int'(cur.round_start) + r, (r % 5) == 4, $urandom_range(40, 0));
      pace();
    end
    drain_all();
    expect_placed();
    expect_equal("feedback records", longint'(all_records()), longint'(planned_records));
    expect_equal("frames", longint'(env_frames), rounds);
    expect_equal("gap frames", longint'(env_gap_frames), 0);
  endtask

  // WINDOW EDGES
  // Every D from 4 to 64 on every feedline: in phase p feedline f takes
  // D = 4 + (p + 16 f) mod 61. B is the smallest count that reaches 240
  // samples plus (p + f) mod 4, so W takes each residue modulo 4 that D
  // allows. Each feedline then runs eight windows, starting at lanes 0 to 3
  // twice, so the last sample falls at every lane too. Round k of a phase is
  // the k-th window of every feedline.
  task automatic test_adc_straddle();
    zq_adc_setup_t setup;
    logic [1:0] resp;
    int first_d, last_d, phases, round, d, b, windows;
    setup = env_default_setup();
    all_checks(setup);
    setup.timeout = 600;
    begin_run(setup);

    first_d = plusarg_or("first_d", ZqDecimMin);
    last_d = plusarg_or("last_d", ZqDecimMax);
    phases = last_d - first_d + 1;
    round = int'(cur.round_start);
    windows = 0;
    for (int p = 0; p < phases; p++) begin
      drain_all(20_000);
      for (int f = 0; f < Feedlines; f++) begin
        d = first_d + (p + 16 * f) % phases;
        b = (ZqWindowMin + d - 1) / d + (p + f) % 4;
        set_window(cur, f, d, b, (7 * p + 5 * f) % 32);
        env_set_feedline(f, d, b, cur.align[f], resp);
        if (resp != ZqRespOkay)
          env_fail($sformatf("test: FEEDLINE %0d D %0d B %0d refused", f, d, b));
      end
      env_enable(1);
      for (int k = 0; k < 8; k++) begin
        for (int f = 0; f < Feedlines; f++)
          window_at_lane(f, (k + f) % 4, $urandom_range(9, 1), 8'hff, round, 1'b0,
                         $urandom_range(3, 0));
        windows += Feedlines;
        round++;
        pace();
      end
    end
    drain_all();
    expect_placed();
    expect_equal("feedback records", longint'(all_records()), 8 * windows);
    expect_equal("OVERRUN records", longint'(env_status_count[ZqStOverrun]), 0);
    expect_equal("frames", longint'(env_frames), round - int'(cur.round_start));
    expect_equal("gap frames", longint'(env_gap_frames), 0);
    expect_equal("window feedback latency", env_max_window_latency, ZqAdcFbLatency);
  endtask

  // ZERO GAP AND GAPS OF ONE TO THREE SAMPLES
  // On the test feedline, pairs of windows: the first starts at each lane,
  // the second 0, 1, 2 or 3 samples after the first ends; then a chain of
  // zero-gap windows, whose start lane moves with W modulo 4. The other
  // feedlines carry the same rounds with gaps of 4 to 40 samples.
  task automatic test_adc_zero_gap();
    zq_adc_setup_t setup;
    logic [1:0] resp;
    int d_list[5] = '{4, 5, 7, 6, 9};
    int b_list[5] = '{60, 49, 35, 41, 27};
    int test_f, round, windows;
    setup = env_default_setup();
    all_checks(setup);
    setup.timeout = 2000;
    begin_run(setup);
    test_f = $urandom_range(Feedlines - 1, 0);
    round = int'(cur.round_start);
    windows = 0;
    foreach (d_list[p]) begin
      drain_all(20_000);
      for (int f = 0; f < Feedlines; f++) begin
        set_window(cur, f, d_list[(p+f)%5], b_list[(p+f)%5],
                   (f == test_f) ? $urandom_range(31, 0) : $urandom_range(7, 0));
        env_set_feedline(f, cur.decim[f], cur.boxcars[f], cur.align[f], resp);
        if (resp != ZqRespOkay) env_fail($sformatf("test: FEEDLINE %0d refused", f));
      end
      env_enable(1);
      for (int lane = 0; lane < 4; lane++) begin
        for (int gap = 0; gap < 4; gap++) begin
          window_at_lane(test_f, lane, 8, 8'hff, round, 1'b0, $urandom_range(3, 0));
          window_after(test_f, gap, 8'hff, round + 1, 1'b0, $urandom_range(3, 0));
          for (int f = 0; f < Feedlines; f++) begin
            if (f == test_f) continue;
            window_after(f, $urandom_range(40, 4), 8'hff, round, 1'b0, $urandom_range(3, 0));
            window_after(f, $urandom_range(40, 4), 8'hff, round + 1, 1'b0, $urandom_range(3, 0));
          end
          round += 2;
          windows += 2 * Feedlines;
          pace();
        end
      end
      for (int k = 0; k < 8; k++) begin
        for (int f = 0; f < Feedlines; f++)
          window_after(f, (f == test_f) ? 0 : $urandom_range(40, 4), 8'hff, round, 1'b0,
                       $urandom_range(3, 0));
        round++;
        windows += Feedlines;
        pace();
      end
    end
    drain_all();
    expect_placed();
    expect_equal("feedback records", longint'(all_records()), 8 * windows);
    expect_equal("OVERRUN records", longint'(env_status_count[ZqStOverrun]), 0);
    expect_equal("frames", longint'(env_frames), round - int'(cur.round_start));
    expect_equal("gap frames", longint'(env_gap_frames), 0);
  endtask

  // WINDOWS ENDING IN ONE CYCLE
  // Every feedline has its own D, B and ALIGN. Each round the four windows
  // end in the same cycle L, at random lanes of its word, eight tones each,
  // so 32 records meet in the lanes and the merge. One window in twelve has
  // an empty mask and gives no record, and its round closes by timeout. Some
  // rounds also have an OVERRUN trigger inside one window, whose records pass
  // at the same time.
  task automatic test_adc_same_end();
    zq_adc_setup_t setup;
    longint unsigned end_cycle, s, placed;
    longint unsigned end_of[int];  // L of each window, by feedline and round
    longint latency, worst;
    int rounds, round, f_over, key;
    bit overrun_placed;
    setup = env_default_setup();
    all_checks(setup);
    set_window(setup, 0, 4, 60, 0);
    set_window(setup, 1, 5, 97, 13);
    set_window(setup, 2, 11, 40, 31);
    set_window(setup, 3, 64, 9, 6);
    setup.timeout = timeout_for(setup, 200);
    begin_run(setup);
    rounds = plusarg_or("rounds", 40);
    round = int'(cur.round_start);
    for (int r = 0; r < rounds; r++) begin
      // the earliest common end that every feedline can still reach
      end_cycle = cycle + LeadCycles + 2;
      for (int f = 0; f < Feedlines; f++) begin
        s = plan_end[f] + longint'($urandom_range(12, 0));
        if (s < 4 * (cycle + LeadCycles + 1) + cur.align[f])
          s = 4 * (cycle + LeadCycles + 1) + cur.align[f];
        if ((s + window_len(f) - 1) / 4 + 1 > end_cycle)
          end_cycle = (s + window_len(f) - 1) / 4 + 1;
      end
      for (int f = 0; f < Feedlines; f++) begin
        s = 4 * end_cycle + longint'($urandom_range(3, 0)) + 1 - longint'(window_len(f));
        place(f, s, ($urandom_range(11, 0) == 0) ? 0 : 8'hff, round, 1'b0, $urandom_range(3, 0),
              placed);
        if (placed != s)
          env_fail($sformatf("test: window on feedline %0d moved from %0d to %0d", f, s, placed));
        end_of[65536*f+round%65536] = end_cycle;
      end
      if ($urandom_range(2, 0) == 0) begin
        f_over = $urandom_range(Feedlines - 1, 0);
        overrun_into(f_over, $urandom_range(window_len(f_over) - 1, 8), $urandom_range(255, 1),
                     round, 1'b0, $urandom_range(3, 0), overrun_placed);
      end
      round++;
      pace(0);
    end
    drain_all();
    expect_placed();
    expect_equal("feedback records", longint'(all_records()), longint'(planned_records));
    expect_equal("frames", longint'(env_frames), rounds);
    expect_equal("window feedback latency", env_max_window_latency, ZqAdcFbLatency);

    // tone t of a full mask is record t of its window
    worst = 0;
    foreach (env_fb_log[k]) begin
      if (env_fb_log[k].rec.status == ZqStOverrun) continue;
      key = 65536 * env_fb_log[k].f + int'(env_fb_log[k].rec.round);
      if (!end_of.exists(key)) begin
        env_fail($sformatf("test: record of feedline %0d round %0d has no window", env_fb_log[k].f,
                           env_fb_log[k].rec.round));
        continue;
      end
      latency = longint'(env_fb_log[k].cycle - end_of[key]);
      expect_equal($sformatf("feedback cycle after L of channel %0d round %0d",
                             env_fb_log[k].rec.channel, env_fb_log[k].rec.round), latency,
                   ZqAdcFbLatency + int'(env_fb_log[k].rec.channel) % Tones);
      if (latency > worst) worst = latency;
    end
    expect_equal("latest window record after L", worst, ZqAdcFbLatency + Tones - 1);
    expect_at_most("latest window record after L", worst, ZqAdcFbLimit);
  endtask

  // SHORTEST WINDOWS BACK TO BACK ON EVERY FEEDLINE
  // Windows of 240 samples (D 4, B 60, 60 cycles) follow each other with no
  // gap on all four feedlines, every tone in the mask, each feedline at its
  // own start lane. That is 32 entries per 60 cycles, which the tagger takes
  // at one per cycle, so the expander must never hold a trigger off:
  // trig_ready_o stays high on every feedline from ENABLE to the end, and
  // every trigger is accepted in its planned cycle.
  int ready_low[Feedlines];
  bit ready_watch = 0;

  task automatic watch_ready();
    while (ready_watch) begin
      @(posedge clk);
      for (int f = 0; f < Feedlines; f++)
        if (ready_watch && cycle_valid && !trig_ready[f]) begin
          if (ready_low[f] == 0)
            env_fail($sformatf("test: trig_ready_o[%0d] low at cycle %0d with zero-gap windows",
                               f, cycle));
          ready_low[f]++;
        end
    end
  endtask

  task automatic test_adc_expander_room();
    zq_adc_setup_t setup;
    int rounds, round;
    setup = env_default_setup();
    all_checks(setup);
    for (int f = 0; f < Feedlines; f++) set_window(setup, f, 4, 60, $urandom_range(31, 0));
    setup.timeout = timeout_for(setup, 400);
    begin_run(setup);
    rounds = plusarg_or("rounds", 300);
    round = int'(cur.round_start);
    foreach (ready_low[f]) ready_low[f] = 0;
    ready_watch = 1;
    fork
      watch_ready();
    join_none
    for (int f = 0; f < Feedlines; f++)
      window_at_lane(f, $urandom_range(3, 0), 8 * f, 8'hff, round, 1'b0, $urandom_range(3, 0));
    round++;
    for (int r = 1; r < rounds; r++) begin
      for (int f = 0; f < Feedlines; f++)
        window_after(f, 0, 8'hff, round, 1'b0, $urandom_range(3, 0));
      round++;
      pace();
    end
    env_wait_accepted(-1);
    ready_watch = 0;
    drain_all();
    expect_placed();
    for (int f = 0; f < Feedlines; f++)
      expect_equal($sformatf("cycles with trig_ready_o[%0d] low", f), ready_low[f], 0);
    expect_equal("feedback records", longint'(all_records()), 32 * rounds);
    expect_equal("OVERRUN records", longint'(env_status_count[ZqStOverrun]), 0);
    expect_equal("frames", longint'(env_frames), rounds);
    expect_equal("window feedback latency", env_max_window_latency, ZqAdcFbLatency);
  endtask
