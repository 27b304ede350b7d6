  // SMOKE: one window on feedline 0, one record, its round timed out into a frame
  task automatic test_adc_model_smoke();
    zq_adc_setup_t setup;
    setup = env_default_setup();
    if ($urandom_range(1, 0)) setup.depth = $urandom_range(16, 1);

    env_reset(8);
    env_configure(setup);
    env_trigger(0, 1, 8'h01, 0, 1'b0, 1);
    env_wait_accepted(-1);
    repeat (200) @(posedge clk);
    env_enable(0);
    env_wait_drained(20_000);
    if (env_fb_records[0] != 1) env_fail($sformatf("%0d records, 1 expected", env_fb_records[0]));
    if (env_frames != 1) env_fail($sformatf("%0d frames, 1 expected", env_frames));
  endtask

  // RANDOM TRAFFIC
  // Every feedline sends the tones of each round in turn, with random gaps,
  // start lanes and prepared labels. Some triggers come early (OVERRUN), some
  // repeat a round (DUPLICATE or LATE), some name unmapped tones, some are left
  // out (the round times out or is forced out), and every few rounds is final.
  // Now and then the round numbers jump by more than the window, so that the
  // first trigger of the jump is far and the tagger resynchronises.
  // Window lengths, ALIGN, K, DEPTH and the decoder's tready pattern are drawn
  // per run, and swaps to freshly loaded banks run beside the traffic.
  int random_overrun_percent = 5;
  int random_repeat_percent = 5;
  int random_extra_percent = 5;
  int random_skip_percent = 3;
  int random_jump_percent = 2;
  bit random_done = 0;

  task automatic random_feedline(input int f, input int rounds, ref int round_of[int],
                                 ref bit final_of[int]);
    longint unsigned e;
    longint unsigned at;
    int lane;
    int mask;
    int round;
    int gap;
    int align;
    for (int r = 0; r < rounds; r++) begin
      round = round_of[r];
      mask = random_mask(f, final_of[r]);
      if ($urandom_range(99, 0) < random_extra_percent) mask |= 1 << $urandom_range(7, 0);
      if ($urandom_range(99, 0) < random_repeat_percent && r > 0) round = round_of[r-1];
      if ($urandom_range(99, 0) < random_skip_percent) continue;
      lane = $urandom_range(3, 0);
      align = env_setup.align[f];
      e = env_window_end(f);
      gap = $urandom_range(3, 0) == 0 ? 0 : $urandom_range(200, 0);
      if ($urandom_range(99, 0) < random_overrun_percent) gap = -int'($urandom_range(200, 1));
      at = (longint'(e) + gap - lane - align + 3) / 4;
      if (longint'(at) < longint'(cycle) + 2) at = cycle + 2;
      env_trigger(f, lane, mask, round, final_of[r], $urandom_range(3, 0), at);
      env_wait_accepted(f);
    end
  endtask

  // Swaps to new banks while the traffic runs, each once the last one is done.
  task automatic random_swaps();
    bit ok;
    int swaps;
    if (!$value$plusargs("swaps=%d", swaps)) swaps = 2;
    for (int k = 0; k < swaps && !random_done; k++) begin
      repeat ($urandom_range(3000, 500)) begin
        if (random_done) break;
        @(posedge clk);
      end
      if (random_done) break;
      env_load_shadow(64'($urandom));
      env_swap(ok);
      if (!ok) env_fail("swap refused with none pending");
    end
  endtask

  function automatic int random_mask(input int f, input bit final_round);
    zq_map_entry_t entry;
    int mask = 0;
    for (int t = 0; t < ZqTones; t++) begin
      entry = env_setup.map[8*f+t];
      if (entry.enable && (entry.role == ZqRoleCheck || final_round)) mask |= 1 << t;
    end
    return mask;
  endfunction

  task automatic test_adc_model_random();
    zq_adc_setup_t setup;
    int rounds;
    int first_round;
    bit final_of[int];
    int round_of[int];
    setup = env_default_setup();
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
    void'($value$plusargs("overrun_percent=%d", random_overrun_percent));
    for (int f = 0; f < ZqFeedlines; f++) begin
      case ($urandom_range(3, 0))
        0: begin
          setup.decim[f] = 4;
          setup.boxcars[f] = 60;
        end
        1: begin
          setup.decim[f] = $urandom_range(64, 4);
          setup.boxcars[f] = (240 + setup.decim[f] - 1) / setup.decim[f] + $urandom_range(20, 0);
        end
        2: begin
          setup.decim[f] = 8;
          setup.boxcars[f] = $urandom_range(60, 30);
        end
        default: begin
          setup.decim[f] = 16;
          setup.boxcars[f] = $urandom_range(100, 15);
        end
      endcase
      setup.align[f] = $urandom_range(31, 0);
      setup.kernel_len[0][f] = $urandom_range(4, 1);
      setup.kernel_len[1][f] = $urandom_range(4, 1);
    end
    setup.kernel_mode = $urandom_range(1, 0);
    // a few tones unmapped, their indices closed up
    begin
      int checks = 0;
      int data = 0;
      for (int c = 0; c < Channels; c++) begin
        if ($urandom_range(9, 0) == 0 && c != 0) setup.map[c] = '0;
        else if (c < 24) setup.map[c] = env_map_word(ZqRoleCheck, checks++, c + 64);
        else setup.map[c] = env_map_word(ZqRoleData, data++, c + 64);
      end
    end
    setup.timeout = 4096;
    setup.round_start = 16'($urandom);
    first_round = int'(setup.round_start);
    void'($value$plusargs("jump_percent=%d", random_jump_percent));
    for (int r = 0; r < rounds; r++) begin
      final_of[r] = $urandom_range(6, 0) == 0;
      round_of[r] = r == 0 ? first_round : round_of[r-1] + 1;
      if (r > 0 && $urandom_range(99, 0) < random_jump_percent)
        round_of[r] += int'($urandom_range(300, 40));
      round_of[r] &= 16'hffff;
    end

    if ($urandom_range(1, 0)) setup.depth = $urandom_range(16, 1);

    env_reset(8);
    env_configure(setup);
    case ($urandom_range(3, 0))
      0: env_set_tready(SinkRandom, 70);
      1: env_set_tready(SinkBursts, 40, 10);
      default: env_set_tready(SinkAlways);
    endcase
    random_done = 0;
    fork
      begin
        fork
          random_feedline(0, rounds, round_of, final_of);
          random_feedline(1, rounds, round_of, final_of);
          random_feedline(2, rounds, round_of, final_of);
          random_feedline(3, rounds, round_of, final_of);
        join
        random_done = 1;
      end
      random_swaps();
    join
    repeat (100) @(posedge clk);
    env_set_tready(SinkAlways);
    env_enable(0);
    env_wait_drained(100_000);
    if (env_frames + env_gap_frames == 0) env_fail("no frame at all");
    // moments and histogram of the whole run against the statistics model
    env_stats_compare();
  endtask
