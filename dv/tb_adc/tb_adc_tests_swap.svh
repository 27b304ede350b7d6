  // BANK CHECKS FROM THE FEEDBACK LOG
  // Every classified record of one round carries one bank. An UNMAPPED
  // record takes the bank of its round at its trigger's acceptance, which a
  // later swap request can change for the round's other records.
  function automatic void expect_one_bank_per_round();
    int bank_of[int];
    int round;
    foreach (env_fb_log[k]) begin
      if (env_fb_log[k].rec.status == ZqStUnmapped || env_fb_log[k].rec.status == ZqStOverrun)
        continue;
      round = int'(env_fb_log[k].rec.round);
      if (!bank_of.exists(round)) bank_of[round] = int'(env_fb_log[k].rec.bank);
      else if (bank_of[round] != int'(env_fb_log[k].rec.bank))
        env_fail($sformatf("test: round %0d has records of both banks (channel %0d at cycle %0d)",
                           round, env_fb_log[k].rec.channel, env_fb_log[k].cycle));
    end
  endfunction

  // Records of rounds from first_round on, logged from index from on, carry
  // the bank given; earlier rounds carry the other.
  function automatic void expect_bank_split(input int from, input logic [15:0] first_round,
                                            input bit bank);
    for (int k = from; k < env_fb_log.size(); k++) begin
      if (env_fb_log[k].rec.status == ZqStUnmapped || env_fb_log[k].rec.status == ZqStOverrun)
        continue;
      if ((round_diff(env_fb_log[k].rec.round, first_round) >= 0) !=
          (env_fb_log[k].rec.bank == bank))
        env_fail($sformatf("test: round %0d record on bank %0d, R_SWAP %0d",
                           env_fb_log[k].rec.round, env_fb_log[k].rec.bank, first_round));
    end
  endfunction

  task automatic active_bank(output int bank);
    logic [31:0] status;
    read_status(status);
    bank = int'(status[3]);
  endtask

  // Different K, output shifts and tap shapes in the two banks, so that a
  // window that mixed banks would show in its I and Q. K stays small, since
  // every tap of every tone is loaded through the register window.
  function automatic void distinct_banks(ref zq_adc_setup_t setup);
    int shift, taps;
    setup.same_banks = 0;
    setup.kernel_mode = 1;
    for (int f = 0; f < Feedlines; f++) begin
      taps = (setup.boxcars[f] < 24) ? setup.boxcars[f] : 24;
      setup.kernel_len[0][f] = $urandom_range(taps, 1);
      setup.kernel_len[1][f] = 1 + (setup.kernel_len[0][f] + $urandom_range(taps - 1, 1)) % taps;
      shift = $clog2(16384 * setup.decim[f] * setup.boxcars[f]) - 3;
      for (int t = 0; t < Tones; t++) begin
        setup.out_shift[0][8*f+t] = shift;
        setup.out_shift[1][8*f+t] = shift + ((t % 2 == 0) ? 1 : -1);
      end
    end
  endfunction

  task automatic wait_until(input longint unsigned target);
    while (cycle < target) @(posedge clk);
  endtask

  // SWAP IN THE MIDDLE OF A ROUND
  // The two banks hold different mixtures, taps, K and shifts. Each round
  // has its four triggers eight cycles apart, feedline by feedline in a
  // rotating order, and a swap is requested so that it meets the round near
  // one of them, from four cycles before to four after, while the previous
  // round's windows still run. R_SWAP must then be this round or the next,
  // and every record of a round uses one bank.
  task automatic test_adc_swap_mid();
    zq_adc_setup_t setup;
    longint unsigned s;
    logic [31:0] value;
    bit ok;
    int round, first, rounds, order_f, offset, aim, old_bank, from;
    setup = env_default_setup();
    all_checks(setup);
    for (int f = 0; f < Feedlines; f++) set_window(setup, f, 4 + f, 60 + 10 * f, 4 * f);
    distinct_banks(setup);
    setup.timeout = timeout_for(setup, 400);
    begin_run(setup);
    rounds = plusarg_or("rounds", 36);
    first = int'(cur.round_start);
    round = first;
    for (int r = 0; r < rounds; r++) begin
      // triggers eight cycles apart, each window after the feedline's last
      for (int k = 0; k < Feedlines; k++) begin
        order_f = (k + r) % Feedlines;
        s = 4 * (cycle + 40 + 8 * k) + cur.align[order_f] + $urandom_range(3, 0);
        if (s < plan_end[order_f]) s = plan_end[order_f] + 4 * (8 * k) + $urandom_range(3, 0);
        place(order_f, s, 8'hff, round, 1'b0, $urandom_range(3, 0), s);
      end

      // a swap meeting the round near the trigger of feedline aim
      if (r % 2 == 0) begin
        env_load_shadow(64'($urandom));
        aim = $urandom_range(Feedlines - 1, 0);
        offset = int'($urandom_range(8, 0)) - 4;
        active_bank(old_bank);
        from = env_fb_log.size();
        fork
          begin
            wait_until(longint'(planned[aim][planned[aim].size()-1]) + offset - 2);
            env_swap(ok);
            if (!ok) env_fail("test: swap refused with none pending");
          end
          pace(0);
        join
        reg_read(ZqRegRSwap, value);
        if (value[15:0] != 16'(round) && value[15:0] != 16'(round + 1))
          env_fail($sformatf("test: R_SWAP %0d for a swap met by round %0d", value[15:0], round));
        env_wait_swap_done(20_000);
        expect_bank_split(from, value[15:0], !old_bank);
      end
      round++;
      pace(0);
    end
    drain_all();
    expect_one_bank_per_round();
    expect_equal("frames", longint'(env_frames), rounds);
  endtask

  // FAR AND UNMAPPED TRIGGERS BEFORE A SWAP
  // Neither a far trigger with one mapped tone nor a trigger whose tones are
  // all disabled raises the highest round, so a swap requested after them
  // takes R_swap one past the last round sent and completes. A far trigger
  // and an OVERRUN trigger of its tone resynchronise to its round, which then
  // gives R_swap, and so do two such pairs of neighbouring rounds on two
  // feedlines.
  task automatic test_adc_far_trigger();
    zq_adc_setup_t setup;
    logic [31:0] value;
    longint unsigned at, placed;
    bit ok, overrun_placed;
    int round, first, far, old_bank, from, unmapped_f;
    setup = env_default_setup();
    all_checks(setup);
    unmapped_f = $urandom_range(Feedlines - 1, 0);
    setup.map[8*unmapped_f+6] = '0;
    setup.map[8*unmapped_f+7] = '0;
    for (int c = 0; c < Channels; c++)
      if (setup.map[c][31])
        setup.map[c] = map_word(ZqRoleCheck, (c < 8 * unmapped_f + 6) ? c : c - 2, c);
    setup.timeout = 1000;
    begin_run(setup);
    first = int'(cur.round_start);
    round = first;

    for (int pass = 0; pass < 4; pass++) begin
      repeat (5) begin
        send_round(round++, 1'b0, $urandom_range(30, 0));
        pace();
      end
      env_wait_accepted(-1);
      wait_cycles(100);

      // far (pass 0, 2) or all-unmapped (pass 1, 3) triggers, one tone each
      far = round + 32 + $urandom_range(20000, 0);
      case (pass)
        0: window_after(0, 8, 8'h01, far, 1'b0, 0);
        1: window_after(unmapped_f, 8, 8'hc0, round + 2, 1'b0, 0);
        2: begin
          window_after(1, 8, 8'h10, far, 1'b1, 3);
          window_after(unmapped_f, 8, 8'hc0, far + 1, 1'b0, 1);
        end
        default: window_after(unmapped_f, 8, 8'hc0, far, 1'b0, 2);
      endcase
      env_wait_accepted(-1);
      wait_cycles(20);

      env_load_shadow(64'($urandom));
      active_bank(old_bank);
      from = env_fb_log.size();
      env_swap(ok);
      if (!ok) env_fail("test: swap refused with none pending");
      reg_read(ZqRegRSwap, value);
      expect_equal("R_SWAP after a far or unmapped trigger", longint'(value[15:0]),
                   longint'(16'(round)));
      repeat (3) begin
        send_round(round++, 1'b0, $urandom_range(30, 0));
        pace();
      end
      env_wait_swap_done(5_000);
      expect_bank_split(from, value[15:0], !old_bank);
    end

    // A far trigger of one tone and an OVERRUN trigger of that tone one cycle
    // later resynchronise the tagger at the second: their entries are the
    // lead entries of one feedline, and also two consecutive out-of-range
    // entries, as the rule before the per-feedline pairs took them.
    env_wait_accepted(-1);
    wait_cycles(100);
    far = round + 40 + $urandom_range(1000, 0);
    window_after(0, 8, 8'h01, far, 1'b0, 0);
    overrun_into(0, 4, 8'h01, far, 1'b0, 0, overrun_placed);
    if (!overrun_placed) env_fail("test: no OVERRUN trigger behind the far trigger");
    env_wait_accepted(-1);
    wait_cycles(20);
    env_load_shadow(64'($urandom));
    active_bank(old_bank);
    from = env_fb_log.size();
    env_swap(ok);
    if (!ok) env_fail("test: swap refused with none pending");
    reg_read(ZqRegRSwap, value);
    expect_equal("R_SWAP after a resynchronisation", longint'(value[15:0]), longint'(16'(far + 1)));
    round = far + 1;
    repeat (4) begin
      send_round(round++, 1'b0, $urandom_range(30, 0));
      pace();
    end
    env_wait_swap_done(5_000);
    expect_bank_split(from, value[15:0], !old_bank);

    // Two such pairs, round y on feedline 0 in cycles c and c + 1, and y - 1
    // on feedline 1 in cycles c + 2 and c + 3, all accepted before the window
    // base moves. The first pair resynchronises to y. The entries of y - 1
    // are far but lie behind the new window base when they are tagged, so
    // they resynchronise nothing.
    env_wait_accepted(-1);
    wait_cycles(100);
    far = round + 100 + $urandom_range(1000, 0);
    at = cycle + LeadCycles + 2;
    for (int f = 0; f < 2; f++)
      if ((plan_end[f] + 3) / 4 + 2 > at) at = (plan_end[f] + 3) / 4 + 2;
    place(0, 4 * at + cur.align[0], 8'h01, far, 1'b0, 0, placed);
    place(0, 4 * (at + 1) + cur.align[0], 8'h01, far, 1'b0, 0, placed);
    place(1, 4 * (at + 2) + cur.align[1], 8'h01, far - 1, 1'b0, 0, placed);
    place(1, 4 * (at + 3) + cur.align[1], 8'h01, far - 1, 1'b0, 0, placed);
    env_wait_accepted(-1);
    if (env_last_accept(1) != env_last_accept(0) + 2)
      env_fail("test: the far pairs were not accepted in consecutive cycles");
    wait_cycles(20);
    env_load_shadow(64'($urandom));
    active_bank(old_bank);
    from = env_fb_log.size();
    env_swap(ok);
    if (!ok) env_fail("test: swap refused with none pending");
    reg_read(ZqRegRSwap, value);
    expect_equal("R_SWAP after two far triggers", longint'(value[15:0]), longint'(16'(far + 1)));
    round = far + 1;
    repeat (4) begin
      send_round(round++, 1'b0, $urandom_range(30, 0));
      pace();
    end
    env_wait_swap_done(5_000);
    expect_bank_split(from, value[15:0], !old_bank);
    drain_all();
    expect_round_order(16'(first), 16'(round));
    expect_one_bank_per_round();
  endtask

  // DISABLE AND RESTART WITH WINDOWS IN FLIGHT
  // Long windows run on every feedline when a swap is requested and ENABLE
  // is cleared. RESTART is then tried every 50 to 150 cycles: it is refused
  // while STATUS shows the block not drained, and taken once drained, when it
  // completes the swap. The former active bank is then rewritten and a new
  // run starts; the model's banks give every record's window and LLR, so a
  // record that used a rewritten bank shows. The last pass has no swap.
  task automatic test_adc_drain_restart();
    zq_adc_setup_t setup;
    logic [31:0] status, status_after;
    bit ok;
    int round, refusals, attempts, new_bank;
    setup = env_default_setup();
    all_checks(setup);
    for (int f = 0; f < Feedlines; f++)
      set_window(setup, f, 4 + 4 * f, 4800 / (4 + 4 * f) - $urandom_range(20, 0),
                 $urandom_range(31, 0));
    distinct_banks(setup);
    setup.timeout = timeout_for(setup, 300);
    begin_run(setup);

    for (int pass = 0; pass < 3; pass++) begin
      round = int'(cur.round_start);
      for (int r = 0; r < 2; r++) begin
        send_round(round++, 1'b0, $urandom_range(200, 0));
        pace();
      end
      env_load_shadow(64'($urandom));
      active_bank(new_bank);
      new_bank = 1 - new_bank;

      // the last round's windows under way, a swap, then ENABLE cleared
      send_round(round++, 1'b0, $urandom_range(40, 0));
      env_wait_accepted(-1);
      wait_cycles($urandom_range(200, 10));
      if (pass != 2) begin
        env_swap(ok);
        if (!ok) env_fail("test: swap refused with none pending");
      end
      wait_cycles($urandom_range(100, 4));
      env_enable(0);
      read_status(status);
      if (status[1]) env_fail("test: drained with windows in flight");
      if (pass != 2 && !status[2]) env_fail("test: swap complete with old-bank windows in flight");

      // RESTART refused until drained
      refusals = 0;
      attempts = 0;
      do begin
        read_status(status);
        try_restart(ok);
        attempts++;
        if (ok) begin
          if (!status[1]) begin
            read_status(status_after);
            if (!status_after[1]) env_fail("test: RESTART taken while not drained");
          end
        end else begin
          refusals++;
          if (status[1]) env_fail("test: RESTART refused while drained");
          wait_cycles($urandom_range(150, 50));
        end
      end while (!ok && attempts < 200);
      if (refusals == 0) env_fail("test: RESTART never refused with windows in flight");
      read_status(status);
      if (status[2]) env_fail("test: swap still pending after RESTART");
      if (pass != 2 && int'(status[3]) != new_bank)
        env_fail($sformatf("test: bank %0d active after RESTART, expected %0d", status[3],
                           new_bank));

      // the former active bank rewritten, then a new run from ROUND_START
      env_load_shadow(64'($urandom));
      env_enable(1);
      round = int'(cur.round_start);
      for (int r = 0; r < 3; r++) begin
        send_round(round++, 1'b0, $urandom_range(200, 0));
        pace();
      end
      drain_all(50_000);
      try_restart(ok);
      if (!ok) env_fail("test: RESTART refused after the drain");
      env_enable(1);
    end
    drain_all(50_000);
  endtask

  // SWAP PROGRESS UNDER LATE TRIGGERS
  // Ten complete rounds leave as frames, so every round below R_swap has
  // been handed over and the round condition holds once the request takes
  // effect. Just before the request, every feedline starts a window of a
  // round below R_swap on the old bank, which holds the swap off for up to a
  // window. After the request, every feedline holds trig_valid high with
  // rounds below R_swap for thousands of cycles, so they arrive as fast as
  // the ports take them. The banks differ in mixtures, taps, K and output
  // shifts. The swap must complete within 1,240 cycles of the round
  // condition. Triggers accepted before the completion are swap-late (LATE,
  // not classified, old bank) and later ones use the new bank, and the
  // moments must match the model.
  task automatic test_adc_swap_late();
    zq_adc_setup_t setup;
    logic [31:0] status;
    longint unsigned response, last_pending, first_done, x, accepted;
    int round, first, old_bank, from;
    bit ok;
    setup = env_default_setup();
    all_checks(setup);
    set_window(setup, 0, 4, 60, $urandom_range(31, 0));
    set_window(setup, 1, 4, 1200, $urandom_range(31, 0));
    set_window(setup, 2, 8, 125, $urandom_range(31, 0));
    set_window(setup, 3, 5, 48, $urandom_range(31, 0));
    distinct_banks(setup);
    setup.timeout = timeout_for(setup, 400);
    begin_run(setup);
    env_set_tready(SinkAlways);
    first = int'(cur.round_start);
    round = first;

    for (int pass = 0; pass < 2; pass++) begin
      repeat (10) begin
        send_round(round++, 1'b0, $urandom_range(16, 0));
        pace();
      end
      env_wait_accepted(-1);
      while (round_diff(16'(env_frame_log.size() == 0 ? first : env_frame_log[$].round + 1),
                        16'(round)) < 0)
        @(posedge clk);
      env_load_shadow(64'($urandom));
      active_bank(old_bank);

      // old-bank windows of a LATE round, then the request
      for (int f = 0; f < Feedlines; f++)
        window_after(f, 0, 8'hff, round - 2 - f, 1'b0, $urandom_range(2, 0));
      env_wait_accepted(-1);
      from = env_fb_log.size();
      env_swap(ok);
      if (!ok) env_fail("test: swap refused with none pending");
      response = u_axil.response_cycle;
      expect_equal("R_SWAP", longint'(env_last_r_swap()), longint'(16'(round)));

      // LATE triggers as fast as the ports take them
      for (int f = 0; f < Feedlines; f++)
        env_flood(f, 3000 + 500 * f, $urandom_range(3, 0), 8'hff, round - 1 - f - 3 * pass, 1'b0,
                  $urandom_range(2, 0));
      last_pending = response;
      first_done = 0;
      do begin
        env_read_status(status);
        if (status[2]) last_pending = u_axil.read_accept_cycle + 2;
        else first_done = u_axil.read_accept_cycle + 2;
      end while (status[2] && cycle < response + 4000);
      expect_at_most("cycles from the round condition to the swap's completion",
                     longint'(last_pending - (response + 1)), 1240);
      if (zqma_swap_x(x) != 0) env_fail("test: the model still has the swap pending");
      env_wait_accepted(-1);
      wait_cycles(1500);

      // swap-late before the completion, the new bank after it
      for (int k = from; k < env_fb_log.size(); k++) begin
        accepted = (env_fb_log[k].rec.timestamp - longint'(cur.align[env_fb_log[k].f])) / 4;
        if (accepted <= response) continue;
        if (accepted < last_pending &&
            (env_fb_log[k].rec.status != ZqStLate || !env_fb_log[k].rec.erasure ||
             env_fb_log[k].rec.bank != old_bank))
          env_fail($sformatf("test: round %0d record accepted in cycle %0d, before the swap completed, has status %0d, erasure %0d and bank %0d",
                             env_fb_log[k].rec.round, accepted, env_fb_log[k].rec.status,
                             env_fb_log[k].rec.erasure, env_fb_log[k].rec.bank));
        if (first_done != 0 && accepted > first_done && env_fb_log[k].rec.bank == old_bank)
          env_fail($sformatf("test: round %0d record accepted in cycle %0d, after the swap completed, on the old bank",
                             env_fb_log[k].rec.round, accepted));
      end
    end
    drain_all();
    expect_round_order(16'(first), 16'(round));
    expect_at_least("LATE records", longint'(env_status_count[ZqStLate]), 8);
    expect_at_least("OVERRUN records", longint'(env_status_count[ZqStOverrun]), 8);
    env_stats_compare();
  endtask

  // SWAP-LATE OUT_OF_RANGE TRIGGERS
  // A long old-bank window of a LATE round holds a swap pending whose round
  // condition holds from the request on (R_swap is the next round r). A far
  // pair on feedline 1 for round r + 32767 then moves the window base to
  // r + 32768, which is behind R_swap by serial arithmetic, and the condition
  // must be kept. Two triggers of feedline 2 for round r + 32868, below R_swap
  // and far past the new base, are then swap-late and OUT_OF_RANGE: no
  // window, not classified, old bank. Their lead entries complete a second
  // resynchronisation, after which complete rounds resume behind it.
  task automatic test_adc_swap_late_far();
    zq_adc_setup_t setup;
    logic [31:0] status;
    int round, first, old_bank, from, far_round, late_round, swap_late, pair;
    bit ok;
    setup = env_default_setup();
    all_checks(setup);
    set_window(setup, 0, 4, 1200, $urandom_range(31, 0));
    for (int f = 1; f < Feedlines; f++) set_window(setup, f, 4, 60, $urandom_range(31, 0));
    distinct_banks(setup);
    setup.timeout = timeout_for(setup, 400);
    begin_run(setup);
    env_set_tready(SinkAlways);
    first = int'(cur.round_start);
    round = first;

    repeat (4) begin
      send_round(round++, 1'b0, $urandom_range(16, 0));
      pace();
    end
    env_wait_accepted(-1);
    while (round_diff(16'(env_frame_log.size() == 0 ? first : env_frame_log[$].round + 1),
                      16'(round)) < 0)
      @(posedge clk);
    env_load_shadow(64'($urandom));
    active_bank(old_bank);

    // the old-bank window, then the request
    window_after(0, 0, 8'hff, round - 2, 1'b0, $urandom_range(2, 0));
    env_wait_accepted(-1);
    from = env_fb_log.size();
    env_swap(ok);
    if (!ok) env_fail("test: swap refused with none pending");
    expect_equal("R_SWAP", longint'(env_last_r_swap()), longint'(16'(round)));

    // the far pair, on the new bank
    far_round = round + 32767;
    late_round = round + 32868;
    window_after(1, 0, 8'hff, far_round, 1'b0, $urandom_range(2, 0));
    window_after(1, 0, 8'hff, far_round, 1'b0, $urandom_range(2, 0));
    env_wait_accepted(1);
    wait_cycles(40);
    env_read_status(status);
    if (!status[2])
      env_fail("test: the swap completed before the swap-late triggers; the test needs a longer window");

    // two swap-late triggers far past the new base
    window_after(2, 0, 8'hff, late_round, 1'b0, $urandom_range(2, 0));
    window_after(2, 0, 8'hff, late_round, 1'b0, $urandom_range(2, 0));
    env_wait_accepted(2);
    env_read_status(status);
    if (!status[2])
      env_fail("test: the swap completed before the swap-late triggers were accepted");
    env_wait_swap_done(3000);
    wait_cycles(400);

    // records of the pair and of the swap-late triggers
    swap_late = 0;
    pair = 0;
    for (int k = from; k < env_fb_log.size(); k++) begin
      if (env_fb_log[k].rec.status != ZqStOutOfRange) continue;
      if (env_fb_log[k].f == 1 && env_fb_log[k].rec.round == 16'(far_round) &&
          !env_fb_log[k].rec.erasure && int'(env_fb_log[k].rec.bank) != old_bank)
        pair++;
      else if (env_fb_log[k].f == 2 && env_fb_log[k].rec.round == 16'(late_round) &&
               env_fb_log[k].rec.erasure && int'(env_fb_log[k].rec.bank) == old_bank &&
               env_fb_log[k].rec.llr == 0)
        swap_late++;
      else
        env_fail($sformatf("test: OUT_OF_RANGE record of feedline %0d round %0d, erasure %0d, bank %0d",
                           env_fb_log[k].f, env_fb_log[k].rec.round, env_fb_log[k].rec.erasure,
                           env_fb_log[k].rec.bank));
    end
    expect_equal("classified OUT_OF_RANGE records of the far pair", pair, 2 * Tones);
    expect_equal("swap-late OUT_OF_RANGE records", swap_late, 2 * Tones);
    expect_equal("OVERRUN records", longint'(env_status_count[ZqStOverrun]), 0);

    // complete rounds behind the second resynchronisation
    round = late_round + 1;
    repeat (4) begin
      send_round(round++, 1'b0, $urandom_range(16, 0));
      pace();
    end
    drain_all();
    expect_placed();
    expect_equal("feedback records", longint'(all_records()), longint'(planned_records));
    expect_round_order(16'(first), 16'(round));
    env_stats_compare();
  endtask
