  // RANDOM SET-UP
  // Knobs, from plusargs of the same names: the share of feedlines with
  // windows up to 4,800 samples (others up to 800), the share of windows with
  // an OVERRUN trigger inside, and the largest DEPTH drawn.
  int long_percent = 17;
  int overrun_percent = 4;
  int max_depth = 16;

  // D is biased to small values, W to 800 samples or less with one feedline
  // in six up to 4,800 by default. Channels are checks, data qubits or disabled, with
  // indices in random order. TIMEOUT leaves at least 600 cycles beyond the
  // longest window, because the triggers of one round are kept within 200
  // cycles of each other and the model does not predict an entry that meets
  // its round's timer expiry.
  function automatic void random_setup(ref zq_adc_setup_t setup);
    int d, lo, hi, checks, data;
    int channels[$];
    for (int f = 0; f < Feedlines; f++) begin
      case ($urandom_range(3, 0))
        0: d = 4;
        1: d = $urandom_range(12, 4);
        default: d = $urandom_range(ZqDecimMax, ZqDecimMin);
      endcase
      lo = (ZqWindowMin + d - 1) / d;
      hi = (($urandom_range(99, 0) < long_percent) ? ZqWindowMax : 800) / d;
      if (hi > 1200) hi = 1200;
      if (hi < lo) hi = lo;
      set_window(setup, f, d, $urandom_range(hi, lo),
                 ($urandom_range(3, 0) == 0) ? 0 : $urandom_range(31, 0));
    end
    for (int c = 0; c < Channels; c++) channels.push_back(c);
    channels.shuffle();
    checks = $urandom_range(Channels, 1);
    data = $urandom_range(Channels - checks, 0);
    for (int c = 0; c < Channels; c++) setup.map[c] = '0;
    for (int i = 0; i < checks; i++)
      setup.map[channels[i]] = map_word(ZqRoleCheck, i, $urandom_range(255, 0));
    for (int i = 0; i < data; i++)
      setup.map[channels[checks+i]] = map_word(ZqRoleData, i, $urandom_range(255, 0));
    setup.nstates = 0;
    setup.cond_max = 1.0 + real'($urandom_range(99, 0));
    setup.timeout = timeout_for(setup, $urandom_range(2000, 600));
    setup.depth = $urandom_range(max_depth, 1);
    setup.round_start = $urandom_range(65535, 0);
  endfunction

  task automatic random_sink();
    case ($urandom_range(4, 0))
      0, 1: env_set_tready(SinkAlways);
      2: env_set_tready(SinkRandom, $urandom_range(90, 20));
      3: env_set_tready(SinkBursts, $urandom_range(64, 4), $urandom_range(300, 4));
      default: env_set_tready(SinkStall, $urandom_range(3000, 300));
    endcase
  endtask

  function automatic int random_gap();
    int pick = $urandom_range(99, 0);
    if (pick < 25) return 0;
    if (pick < 45) return $urandom_range(3, 1);
    if (pick < 90) return $urandom_range(100, 4);
    return $urandom_range(1000, 101);
  endfunction

  // One round with random masks and gaps, some of them empty. The triggers
  // of the round are accepted within 200 cycles of the latest one.
  task automatic random_round(input int round, input bit final_round, output bit complete);
    longint unsigned s[Feedlines];
    longint unsigned latest, placed;
    int mask[Feedlines];
    int pick;
    bit overrun_placed;
    complete = 1;
    latest = 0;
    for (int f = 0; f < Feedlines; f++) begin
      mask[f] = tone_mask(f, final_round);
      pick = $urandom_range(99, 0);
      if (pick < 8 && mask[f] != 0) begin
        mask[f] &= ~(1 << $urandom_range(Tones - 1, 0));
        complete = 0;
      end else if (pick < 12) begin
        mask[f] |= $urandom_range(255, 0);
      end else if (pick < 14 && mask[f] != 0) begin
        mask[f] = 0;
        complete = 0;
      end
      s[f] = plan_end[f] + longint'(random_gap());
      if (s[f] < 4 * (cycle + LeadCycles) + cur.align[f])
        s[f] = 4 * (cycle + LeadCycles) + cur.align[f] + $urandom_range(3, 0);
      if ((s[f] - cur.align[f]) / 4 > latest) latest = (s[f] - cur.align[f]) / 4;
    end
    for (int f = 0; f < Feedlines; f++) begin
      // a feedline with no tone to send opens an empty window now and then
      if (mask[f] == 0 && $urandom_range(2, 0) != 0) continue;
      if ((s[f] - cur.align[f]) / 4 + 200 < latest)
        s[f] = 4 * (latest - $urandom_range(200, 0)) + (s[f] - cur.align[f]) % 4 + cur.align[f];
      place(f, s[f], mask[f], round, final_round, $urandom_range(3, 0), placed);
      if ($urandom_range(99, 0) < overrun_percent)
        overrun_into(f, $urandom_range(window_len(f) - 1, 4), $urandom_range(255, 1), round,
                     final_round, $urandom_range(3, 0), overrun_placed);
    end
  endtask

  // RANDOM TRAFFIC
  // Phases of a random set-up, each with rounds of random masks and gaps,
  // some final, OVERRUN triggers, a changing decoder backpressure, swaps,
  // jumps ahead, resent rounds, resynchronisations to a far round, and
  // disable and restart with windows in flight.
  task automatic test_adc_random();
    zq_adc_setup_t setup;
    logic [31:0] status;
    int phases, rounds, round, event_pick, far, f;
    int complete_rounds[$];
    bit complete, ok;
    phases = plusarg_or("phases", 4);
    rounds = plusarg_or("rounds", 40);
    long_percent = plusarg_or("long_percent", long_percent);
    overrun_percent = plusarg_or("overrun_percent", overrun_percent);
    max_depth = plusarg_or("max_depth", max_depth);
    for (int p = 0; p < phases; p++) begin
      setup = env_default_setup();
      random_setup(setup);
      begin_run(setup);
      random_sink();
      round = int'(cur.round_start);
      complete_rounds.delete();
      $display("phase %0d: D %0d/%0d/%0d/%0d B %0d/%0d/%0d/%0d, %0d checks, TIMEOUT %0d, DEPTH %0d",
               p, cur.decim[0], cur.decim[1], cur.decim[2], cur.decim[3], cur.boxcars[0],
               cur.boxcars[1], cur.boxcars[2], cur.boxcars[3], check_count(), cur.timeout,
               cur.depth);
      for (int r = 0; r < rounds; r++) begin
        event_pick = $urandom_range(99, 0);
        if (event_pick < 4) begin
          read_status(status);
          if (!status[2]) begin
            env_load_shadow(64'($urandom));
            env_swap(ok);
            if (!ok) env_fail("test: swap refused with none pending");
            $display("[%0d] round %0d: swap, R_SWAP %0d", cycle, round & 32'hffff,
                     env_last_r_swap());
          end
        end else if (event_pick < 7) begin
          env_wait_accepted(-1);
          wait_cycles($urandom_range(300, 0));
          env_enable(0);
          env_wait_drained(200_000);
          try_restart(ok);
          if (!ok) env_fail("test: RESTART refused after the drain");
          env_enable(1);
          $display("[%0d] round %0d: disabled, drained and restarted", cycle, round & 32'hffff);
          round = int'(cur.round_start);
          complete_rounds.delete();
        end else if (event_pick < 9) begin
          // A far round on one feedline, once the others are quiet: a trigger of
          // its lowest mapped tone and an OVERRUN trigger of that tone one cycle
          // later. Their two entries pair as lead entries of one feedline and
          // as consecutive out-of-range entries alike, so the tagger
          // resynchronises at the second under either rule.
          far = round + 40 + $urandom_range(30000, 0);
          for (f = 0; f < Feedlines; f++) if (tone_mask(f, 1'b1) != 0) break;
          if (f < Feedlines) begin
            int lowest;
            bit placed;
            lowest = tone_mask(f, 1'b1) & -tone_mask(f, 1'b1);
            env_wait_accepted(-1);
            wait_cycles(200);
            window_after(f, random_gap(), lowest, far, 1'b1, $urandom_range(3, 0));
            overrun_into(f, 4, lowest, far, 1'b1, $urandom_range(3, 0), placed);
            if (!placed) env_fail("test: no OVERRUN trigger behind the far trigger");
            $display("[%0d] round %0d: far trigger pair on feedline %0d for round %0d", cycle,
                     round & 32'hffff, f, far & 32'hffff);
            round = far + 1;
            complete_rounds.delete();
            pace(0);

            // the next triggers come after the window base has moved, or they
            // would be far as well
            wait_cycles(20);
          end
        end else if (event_pick < 12 && complete_rounds.size() != 0) begin
          // a resent round, complete and closed, so DUPLICATE or LATE
          f = $urandom_range(Feedlines - 1, 0);
          if (tone_mask(f, 1'b1) != 0)
            window_after(f, random_gap(), tone_mask(f, 1'b1),
                         complete_rounds[$urandom_range(complete_rounds.size() - 1, 0)], 1'b0,
                         $urandom_range(3, 0));
        end else if (event_pick < 14) begin
          round += $urandom_range(10, 2);
          $display("[%0d] jump to round %0d", cycle, round & 32'hffff);
        end else if (event_pick < 17) begin
          random_sink();
        end
        random_round(round, $urandom_range(7, 0) == 0, complete);
        if (complete) complete_rounds.push_back(round);
        if (complete_rounds.size() > 8) void'(complete_rounds.pop_front());
        round++;
        pace(0);
      end
      env_set_tready(SinkAlways);
      drain_all(400_000);
      expect_equal("feedback records", longint'(all_records()), longint'(planned_records));
      if (p != phases - 1) env_check_counters();
    end
  endtask

  // LLR ACCURACY
  // Every classified record is compared with the double-precision model
  // (within one LSB under 15 nat, the hard decision agreeing with the sign).
  // Phases of 2- or 3-state mixtures with condition numbers up to 100. The
  // plusarg fit_scale gives the share of channels whose LLR scale is fitted
  // to keep most LLRs short of saturation.
  task automatic test_adc_accuracy();
    zq_adc_setup_t setup;
    int states, rounds, phases;
    real conds[4] = '{1.0, 10.0, 50.0, 100.0};
    states = plusarg_or("states", 2);
    rounds = plusarg_or("rounds", 150);
    phases = plusarg_or("phases", 4);
    env_fit_scale_percent = plusarg_or("fit_scale", 0);
    env_accuracy_on = 1;
    zqm_accuracy_reset();
    for (int p = 0; p < phases; p++) begin
      setup = env_default_setup();
      all_checks(setup);
      setup.nstates = states;
      setup.cond_max = (p < 4) ? conds[p] : 1.0 + real'($urandom_range(99, 0));
      // The generator's traces follow the mixtures loaded last, which are the
      // shadow bank's, so both banks get the same mixtures and taps.
      setup.same_banks = 1;
      // Tones on a grid of whole cycles per window, so that neither another
      // tone nor the mixer's sum frequency leaks into a tone's point.
      for (int f = 0; f < Feedlines; f++) begin
        int grid[$];
        for (int k = 2; k <= 20; k++) grid.push_back(k);
        grid.shuffle();
        for (int t = 0; t < Tones; t++)
          setup.freq[8*f+t] = 32'((longint'(grid[t]) << 32) /
                                  longint'(setup.decim[f] * setup.boxcars[f]));
      end
      begin_run(setup);
      for (int r = 0; r < rounds; r++) begin
        send_round(int'(cur.round_start) + r, 1'b0, $urandom_range(8, 0));
        pace();
      end
      drain_all();
      expect_equal("classified records", longint'(env_status_count[ZqStNormal]), 32 * rounds);
      if (p != phases - 1) env_check_counters();
    end
    void'(zqm_accuracy_summary());
  endtask

  // CALIBRATION STATISTICS
  // E of every feedline rebuilt from the accepted triggers, to tell OVERRUN
  // triggers apart without the model.
  function automatic void count_labelled(output longint unsigned count[Channels][ZqStates]);
    longint unsigned window_end[Feedlines];
    longint unsigned s;
    zq_map_entry_t entry;
    int f;
    foreach (window_end[i]) window_end[i] = 0;
    foreach (count[c, st]) count[c][st] = 0;
    foreach (env_trig_log[k]) begin
      f = env_trig_log[k].f;
      s = 4 * env_trig_log[k].cycle + env_trig_log[k].trig.lane + longint'(cur.align[f]);
      if (s < window_end[f]) continue;
      window_end[f] = s + longint'(window_len(f));
      if (env_trig_log[k].trig.prepared == 2'd3) continue;
      for (int t = 0; t < Tones; t++) begin
        entry = cur.map[8*f+t];
        if (env_trig_log[k].trig.tone_mask[t] && entry.enable)
          count[8*f+t][env_trig_log[k].trig.prepared]++;
      end
    end
  endfunction

  // The moments, the histogram of one channel and an unfiltered capture are
  // compared exactly with the model after a run with every label. A capture
  // filtered on one tone is then filled by a trigger held high on its
  // feedline. Last, a calibration run after a clear, with labels 0 to 2 and
  // an OVERRUN trigger in about one window in a hundred: the moment counts
  // must be exactly those of the real points.
  task automatic test_adc_stats();
    zq_adc_setup_t setup;
    longint unsigned count[Channels][ZqStates];
    int unsigned words[12];
    int hist_channel, offset_i, offset_q, shift, round, f, overruns;
    bit overrun_placed;
    setup = env_default_setup();
    all_checks(setup);
    setup.timeout = 5000;
    begin_run(setup);
    round = int'(cur.round_start);

    // histogram around the means of one channel's states
    hist_channel = $urandom_range(Channels - 1, 0);
    void'(zqma_param_words(zqma_active_bank(), hist_channel, words));
    offset_i = 32767;
    offset_q = 32767;
    for (int st = 0; st < ZqStates; st++) begin
      if (int'($signed(words[4*st][15:0])) < offset_i)
        offset_i = int'($signed(words[4*st][15:0]));
      if (int'($signed(words[4*st][31:16])) < offset_q)
        offset_q = int'($signed(words[4*st][31:16]));
    end
    shift = $urandom_range(9, 5);
    offset_i -= 8 << shift;
    offset_q -= 8 << shift;
    if (offset_i < -32768) offset_i = -32768;
    if (offset_q < -32768) offset_q = -32768;
    env_stats_ctrl(1'b1);
    env_stats_set_hist(hist_channel, 3, offset_i, offset_q, shift, shift);
    env_stats_ctrl(1'b0);
    env_capture_arm(1'b0, 0);
    for (int r = 0; r < 40; r++) begin
      send_round(round++, r % 8 == 7, $urandom_range(40, 0));
      pace();
    end
    drain_all();
    env_stats_compare();
    env_capture_wait_full();
    env_capture_read_all();

    // a capture of one tone, filled by a stuck trigger
    f = hist_channel / Tones;
    env_enable(1);
    env_capture_arm(1'b1, hist_channel);
    env_flood(f, 2500, 0, 1 << (hist_channel % Tones), round, 1'b0, 1);
    drain_all();
    env_capture_wait_full();
    env_capture_read_all();
    env_check_counters();

    // calibration run with one OVERRUN trigger in about a hundred windows
    begin_run(setup);
    env_stats_wait_clears();
    env_stats_ctrl(1'b0, 1'b1, 1'b1);
    env_stats_wait_clears();
    overruns = 0;
    round = int'(cur.round_start);
    for (int r = 0; r < plusarg_or("rounds", 200); r++) begin
      for (int ff = 0; ff < Feedlines; ff++) begin
        window_after(ff, $urandom_range(20, 0), tone_mask(ff, 1'b0), round, 1'b0,
                     $urandom_range(2, 0));
        if ($urandom_range(99, 0) == 0) begin
          overrun_into(ff, $urandom_range(window_len(ff) - 1, 4), 8'hff, round, 1'b0,
                       $urandom_range(2, 0), overrun_placed);
          if (overrun_placed) overruns++;
        end
      end
      round++;
      pace();
    end
    drain_all();
    env_stats_compare();
    count_labelled(count);
    for (int c = 0; c < Channels; c++)
      for (int st = 0; st < ZqStates; st++)
        expect_equal($sformatf("moment COUNT of channel %0d state %0d", c, st),
                     env_stats_field(c, st, 0), longint'(count[c][st]));
    expect_at_least("OVERRUN triggers of the calibration run", overruns, 1);
    expect_equal("OVERRUN records", longint'(env_status_count[ZqStOverrun]), 8 * overruns);
  endtask
