  // TRIGGERS BETWEEN A SWAP REQUEST'S EFFECT AND ITS WRITE RESPONSE
  // Every round is handed over, so R_swap is the window base and the round
  // condition holds from the first cycle after the request takes effect. A
  // SWAP write accepted in cycle A takes effect in cycle A + 5, where every
  // trig_ready_o is low, and the bus master holds b_ready off for 40 cycles.
  // In the first trial a LATE window of the old bank accepted before the
  // effect keeps the swap pending past the response. The triggers accepted
  // between the effect and the response with rounds below R_swap are
  // swap-late (LATE, erasure, old bank, no window), and one at R_swap takes
  // the new bank. In the second nothing of the old bank is in flight, so the
  // swap completes in A + 6: a trigger below R_swap accepted there is
  // swap-late, and one accepted in A + 7 is LATE on the new bank.
  typedef struct {
    int f;
    int offset;  // acceptance cycle after A
    int round;
    int mask;
    int status;
    bit erasure;
    bit new_bank;
  } effect_trigger_t;

  // Every record that fills a frame position of one round carries one bank.
  function automatic void expect_frame_bank_per_round();
    int bank_of[int];
    int round;
    foreach (env_fb_log[k]) begin
      if (env_fb_log[k].rec.status != ZqStNormal) continue;
      round = int'(env_fb_log[k].rec.round);
      if (!bank_of.exists(round)) bank_of[round] = int'(env_fb_log[k].rec.bank);
      else if (bank_of[round] != int'(env_fb_log[k].rec.bank))
        env_fail($sformatf("test: round %0d has NORMAL records of both banks (channel %0d at cycle %0d)",
                           round, env_fb_log[k].rec.channel, env_fb_log[k].cycle));
    end
  endfunction

  // One SWAP write with the triggers of the plan, placed from its acceptance
  // on, and the record of every planned trigger checked.
  task automatic swap_effect_trial(input effect_trigger_t plan[$], input int r_swap);
    effect_trigger_t entry;
    longint unsigned accept, response, acc;
    logic [Feedlines-1:0] ready_at_effect;
    int old_bank, from, found, matched;
    int records[];
    bit ok;

    env_load_shadow(64'($urandom));
    active_bank(old_bank);
    records = new[plan.size()];
    foreach (records[k]) records[k] = 0;
    from = env_fb_log.size();
    u_axil.b_delay = 40;
    fork
      env_swap(ok);
      begin
        @(u_axil.write_accepted);
        accept = u_axil.accept_cycle;
        foreach (plan[k])
          env_trigger(plan[k].f, $urandom_range(3, 0), plan[k].mask, plan[k].round, 1'b0,
                      $urandom_range(2, 0), accept + longint'(plan[k].offset));
        while (cycle < accept + 5) @(negedge clk);
        ready_at_effect = trig_ready;
      end
    join
    u_axil.b_delay = 0;
    response = u_axil.response_cycle;
    if (!ok) env_fail("test: swap refused with none pending");
    expect_equal("R_SWAP", longint'(env_last_r_swap()), longint'(16'(r_swap)));
    if (ready_at_effect != '0)
      env_fail($sformatf("test: trig_ready_o 0x%0h in cycle %0d, in which the request takes effect",
                         ready_at_effect, accept + 5));
    if (response <= accept + longint'(plan[$].offset))
      env_fail($sformatf("test: SWAP write accepted in cycle %0d answered in %0d, before the last trigger",
                         accept, response));

    // every trigger in its planned cycle
    foreach (plan[k]) begin
      found = 0;
      foreach (env_trig_log[n])
        if (env_trig_log[n].f == plan[k].f &&
            env_trig_log[n].cycle == accept + longint'(plan[k].offset))
          found = 1;
      if (!found)
        env_fail($sformatf("test: no trigger of feedline %0d accepted in cycle %0d", plan[k].f,
                           accept + longint'(plan[k].offset)));
    end
    env_wait_swap_done(20_000);
    wait_cycles(1500);

    // status, erasure and bank of every record of the planned triggers
    for (int k = from; k < env_fb_log.size(); k++) begin
      acc = (env_fb_log[k].rec.timestamp - longint'(cur.align[env_fb_log[k].f])) / 4;
      matched = -1;
      foreach (plan[p])
        if (plan[p].f == env_fb_log[k].f && acc == accept + longint'(plan[p].offset))
          matched = p;
      if (matched < 0) continue;
      entry = plan[matched];
      records[matched]++;
      if (int'(env_fb_log[k].rec.status) != entry.status ||
          env_fb_log[k].rec.erasure != entry.erasure ||
          int'(env_fb_log[k].rec.bank) != (entry.new_bank ? 1 - old_bank : old_bank))
        env_fail($sformatf({"test: feedline %0d round %0d record accepted in cycle %0d has ",
                            "status %0d, erasure %0d and bank %0d, expected %0d, %0d and %0d"},
                           entry.f, env_fb_log[k].rec.round, acc, env_fb_log[k].rec.status,
                           env_fb_log[k].rec.erasure, env_fb_log[k].rec.bank, entry.status,
                           entry.erasure, entry.new_bank ? 1 - old_bank : old_bank));
    end
    foreach (plan[k])
      expect_equal($sformatf("records of the trigger %0d cycles after the write", plan[k].offset),
                   longint'(records[k]), longint'(popcount(plan[k].mask)));
  endtask

  task automatic test_adc_swap_effect();
    zq_adc_setup_t setup;
    effect_trigger_t plan[$];
    int round, first;

    setup = env_default_setup();
    all_checks(setup);
    for (int f = 0; f < Feedlines; f++) set_window(setup, f, 4, 60, $urandom_range(31, 0));
    distinct_banks(setup);
    setup.timeout = timeout_for(setup, 400);
    begin_run(setup);
    env_set_tready(SinkAlways);
    first = int'(cur.round_start);
    round = first;

    // swap held by an old-bank window
    repeat (6) begin
      send_round(round++, 1'b0, $urandom_range(16, 0));
      pace();
    end
    wait_emitted(first, round);
    plan = '{
        '{0, 2, round - 1, 8'hff, ZqStLate, 1'b0, 1'b0},
        '{0, 6, round - 2, 8'h0f, ZqStLate, 1'b1, 1'b0},
        '{1, 7, round - 2, 8'hff, ZqStLate, 1'b1, 1'b0},
        '{2, 9, round - 1, 8'hff, ZqStLate, 1'b1, 1'b0},
        '{3, 11, round, 8'hff, ZqStNormal, 1'b0, 1'b1}
    };
    swap_effect_trial(plan, round);

    // swap complete in the first cycle after the effect; the first trial's
    // round R_swap times out with one feedline
    round++;
    repeat (2) begin
      send_round(round++, 1'b0, $urandom_range(16, 0));
      pace();
    end
    wait_emitted(first, round);
    plan = '{
        '{0, 6, round - 1, 8'hff, ZqStLate, 1'b1, 1'b0},
        '{1, 7, round - 1, 8'hff, ZqStLate, 1'b0, 1'b1}
    };
    swap_effect_trial(plan, round);

    drain_all();
    expect_frame_bank_per_round();
    expect_round_order(16'(first), 16'(round));
  endtask

  // Every round below stop emitted, so that every round is handed over.
  task automatic wait_emitted(input int first, input int stop);
    env_wait_accepted(-1);
    while (round_diff(16'(env_frame_log.size() == 0 ? first : env_frame_log[$].round + 1),
                      16'(stop)) < 0)
      @(posedge clk);
  endtask
