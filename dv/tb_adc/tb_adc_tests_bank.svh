  // OLD-BANK TRIGGER PAST R_SWAP
  // Round 609 is handed over while its windows still run on every feedline,
  // so the window base is 610 and the triggers of the next cycles are
  // OVERRUN. Feedline 3 sends a far pair for round 810, and feedline 1 three
  // triggers of round 609 on its disabled tones, then one of round
  // 610 - 32700, which is LATE at acceptance. The expander grants the pair's
  // entries and feedline 1's in turn, so the late trigger's entries come last.
  // A SWAP write takes effect between the pair's resynchronisation, which
  // moves the window base to 811, and those entries. R_swap is then 811 and
  // the late trigger's round lies 32,635 rounds past it in serial order, but
  // it was accepted before the request took effect and keeps bank 1.
  localparam int OldBankSwapAt = 24;  // SWAP write acceptance, cycles after the first trigger

  task automatic test_adc_swap_old_bank();
    zq_adc_setup_t setup;
    logic [31:0] value, status;
    longint unsigned start, accept, effect, last_pending, acc, granted;
    longint first_shot, late_shot;
    int first, round, index, old_bank, from, late_round, seen;
    int planned_f[$];
    longint unsigned planned_at[$];
    bit ok;

    // feedline 1 keeps tones 0 and 1
    setup = env_default_setup();
    all_checks(setup);
    for (int t = 2; t < Tones; t++) setup.map[8+t] = '0;
    index = 0;
    for (int c = 0; c < Channels; c++)
      if (setup.map[c][31]) setup.map[c] = map_word(ZqRoleCheck, index++, c);
    for (int f = 0; f < Feedlines; f++) set_window(setup, f, 4, 300, $urandom_range(7, 0));
    distinct_banks(setup);
    setup.timeout = timeout_for(setup, 400);
    setup.round_start = 16'd604;
    begin_run(setup);
    env_set_tready(SinkAlways);
    u_axil.max_delay = 0;
    old_bank = env_active_bank();
    if (old_bank != 1) env_fail($sformatf("test: bank %0d active after the set-up", old_bank));
    first = 604;

    // rounds 604 to 609, the last one's windows still running
    for (round = first; round <= 609; round++) begin
      send_round(round, 1'b0, $urandom_range(16, 0));
      pace();
    end
    env_wait_accepted(-1);
    wait_cycles(30);
    reg_read(ZqRegWindow, value);
    expect_equal("window base before the far pair", longint'(value[15:0]), 610);
    late_round = int'(16'(value[15:0] - 16'd32700));

    // far pair, triggers on disabled tones, then the late trigger
    start = cycle + LeadCycles + 2;
    for (int k = 0; k < 2; k++) begin
      env_trigger(3, $urandom_range(3, 0), 8'hff, 810, 1'b0, $urandom_range(2, 0), start + k);
      planned_f.push_back(3);
      planned_at.push_back(start + k);
    end
    for (int k = 0; k < 3; k++) begin
      env_trigger(1, $urandom_range(3, 0), 8'hfc, 609, 1'b0, $urandom_range(2, 0), start + k);
      planned_f.push_back(1);
      planned_at.push_back(start + k);
    end
    env_trigger(1, $urandom_range(3, 0), 8'hff, late_round, 1'b0, $urandom_range(2, 0), start + 3);
    planned_f.push_back(1);
    planned_at.push_back(start + 3);

    // the request, once the pair has moved the window base
    from = env_fb_log.size();
    wait_until(start + OldBankSwapAt - 2);
    env_swap(ok);
    if (!ok) env_fail("test: swap refused with none pending");
    accept = u_axil.accept_cycle;
    effect = accept + 5;
    expect_equal("R_SWAP", longint'(env_last_r_swap()), 811);

    // rounds from 811 on the new bank, the first two queued while the swap is pending
    round = 811;
    repeat (2) begin
      send_round(round++, 1'b0, $urandom_range(16, 0));
      pace();
    end
    last_pending = effect;
    do begin
      env_read_status(status);
      if (status[2]) last_pending = u_axil.read_accept_cycle + 2;
    end while (status[2] && cycle < effect + 3000);
    if (status[2]) env_fail("test: swap still pending 3,000 cycles after the request");
    else if (int'(status[3]) != 1 - old_bank)
      env_fail($sformatf("test: bank %0d active after the swap", status[3]));
    expect_at_most("cycles from the round condition to the swap's completion",
                   longint'(last_pending - (effect + 1)), 1240);
    repeat (2) begin
      send_round(round++, 1'b0, $urandom_range(16, 0));
      pace();
    end
    drain_all();

    // every trigger of the burst in its planned cycle, the late one before the effect
    foreach (planned_at[k]) begin
      seen = 0;
      foreach (env_trig_log[n])
        if (env_trig_log[n].f == planned_f[k] && env_trig_log[n].cycle == planned_at[k]) seen++;
      if (seen != 1)
        env_fail($sformatf("test: no trigger of feedline %0d accepted in cycle %0d", planned_f[k],
                           planned_at[k]));
    end
    if (start + 3 >= effect)
      env_fail($sformatf("test: the request took effect in cycle %0d, the late trigger came in %0d",
                         effect, start + 3));

    // records of the burst
    first_shot = -1;
    late_shot = -1;
    for (int k = from; k < env_fb_log.size(); k++) begin
      zq_feedback_t rec;
      int f, tone, status_expected;
      rec = env_fb_log[k].rec;
      f = env_fb_log[k].f;
      tone = int'(rec.channel) % Tones;
      acc = (rec.timestamp - longint'(cur.align[f])) / 4;
      if (acc < start || acc > start + 3) continue;
      if (first_shot < 0 || longint'(rec.shot) < first_shot) first_shot = longint'(rec.shot);
      if (rec.round == 16'(late_round) && (late_shot < 0 || longint'(rec.shot) < late_shot))
        late_shot = longint'(rec.shot);
      status_expected = (f == 1 && tone >= 2) ? ZqStUnmapped : ZqStOverrun;
      if (int'(rec.status) != status_expected || !rec.erasure || int'(rec.bank) != old_bank)
        env_fail($sformatf({"test: feedline %0d round %0d tone %0d accepted in cycle %0d has ",
                            "status %0d, erasure %0d and bank %0d, expected %0d, 1 and %0d"}, f,
                           rec.round, tone, acc, rec.status, rec.erasure, rec.bank,
                           status_expected, old_bank));
    end

    // Entries are granted one per cycle, none before start + 2, so shot tags bound the grant
    // of the late trigger's first entry from below.
    granted = start + 2 + longint'(late_shot - first_shot);
    $display("%s", $sformatf({"old bank: triggers from cycle %0d, request in effect in cycle ",
                              "%0d, the late trigger's first entry granted in cycle %0d or ",
                              "later"}, start, effect, granted));
    if (first_shot < 0 || late_shot < 0)
      env_fail("test: no record of the late trigger");
    else if (granted <= effect)
      env_fail($sformatf({"test: the late trigger's first entry may be granted in cycle %0d, ",
                          "before the request takes effect in %0d"}, granted, effect));

    // banks by round, frames and counters
    foreach (env_fb_log[k]) begin
      if (env_fb_log[k].rec.status != ZqStNormal) continue;
      if (int'(env_fb_log[k].rec.bank) != (round_diff(env_fb_log[k].rec.round, 16'd811) >= 0 ?
                                          1 - old_bank : old_bank))
        env_fail($sformatf("test: round %0d record on bank %0d", env_fb_log[k].rec.round,
                           env_fb_log[k].rec.bank));
    end
    expect_round_order(16'(first), 16'(round));
    reg_expect(ZqRegRSwap, 32'd811, 32'hffff);
    counter_value(ZqCntResync, value);
    expect_equal("CNT_RESYNC", longint'(value), 1);
    counter_value(ZqCntSkippedRounds, value);
    expect_equal("CNT_SKIPPED_ROUNDS", longint'(value), 201);
    counter_value(ZqCntOverrun, value);
    expect_equal("CNT_OVERRUN", longint'(value), 2 * Tones + 2);
    counter_value(ZqCntUnmapped, value);
    expect_equal("CNT_UNMAPPED", longint'(value), 4 * (Tones - 2));
    counter_value(ZqCntOutOfRange, value);
    expect_equal("CNT_OUT_OF_RANGE", longint'(value), 0);
    counter_value(ZqCntDiscarded, value);
    expect_equal("CNT_DISCARDED", longint'(value), 0);
    counter_value(ZqCntSwaps, value);
    expect_equal("CNT_SWAPS", longint'(value), 2);
    expect_equal("frames", longint'(env_frames), longint'(round - first - 201));
    expect_equal("gap frames", longint'(env_gap_frames), 1);
  endtask
