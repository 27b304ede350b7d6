  // DIRECTED CHECKS OF SINGLE RULES
  // Each test holds one rule to values worked out from the specification,
  // beside the model's checks of every record. A test task that resets the
  // block stays inline (see the notes on tasks in Verilator), so the part
  // after the set-up is a task of its own.

  // TRIGGER READY AROUND REGISTER WRITES
  // The MONITORS block logs trig_ready_o of every cycle while ready_log_on is
  // set.
  bit ready_log_on = 0;
  logic [Feedlines-1:0] ready_seen[longint unsigned];  // trig_ready_o by cycle while logged

  // Ready high on every feedline from cycle first to cycle last, except
  // low on all of them in cycle low_at when has_low is set.
  task automatic expect_ready(input string what, input longint unsigned first,
                              input longint unsigned last, input bit has_low,
                              input longint unsigned low_at);
    /* verilator no_inline_task */
    logic [Feedlines-1:0] expected;
    int wrong;
    wrong = 0;
    for (longint unsigned c = first; c <= last; c++) begin
      expected = (has_low && c == low_at) ? '0 : '1;
      if (!ready_seen.exists(c)) begin
        env_fail($sformatf("test: %s: trig_ready_o of cycle %0d not watched", what, c));
        return;
      end
      if (ready_seen[c] != expected) begin
        if (wrong == 0)
          env_fail($sformatf("test: %s: trig_ready_o 0x%0h in cycle %0d, expected 0x%0h (write accepted in %0d)",
                             what, ready_seen[c], c, expected, u_axil.accept_cycle));
        wrong++;
      end
    end
    if (wrong > 1) env_fail($sformatf("test: %s: trig_ready_o wrong in %0d cycles", what, wrong));
  endtask

  // One write of kind 0 (SWAP), 1 (CTRL with CLEAR_COUNTERS), 2 (SWAP
  // while one is pending, refused) or 3 (CTRL with ENABLE alone), its
  // response held off for 40 cycles, while ready is watched. The model is
  // not told of the refused request. A SWAP request that takes effect lowers ready in cycle A + 5
  // alone, A being the write's acceptance; nothing else in these writes may.
  task automatic ready_write_trial(input string what, input int kind, input bit takes_effect);
    /* verilator no_inline_task */
    logic [1:0] resp;
    bit ok;
    int saved;
    saved = u_axil.max_delay;
    u_axil.max_delay = 0;
    u_axil.b_delay = 40;
    ready_seen.delete();
    ready_log_on = 1;
    wait_cycles(12);
    case (kind)
      0: begin
        env_swap(ok);
        if (!ok) env_fail($sformatf("test: %s: SWAP write refused", what));
      end
      1: env_clear_counters();
      2: begin
        ctrl_write(ZqRegSwap, 32'd1, resp);
        if (resp != ZqRespSlverr) env_fail($sformatf("test: %s: SWAP write taken", what));
        else env_refused++;
      end
      default: env_enable(1'b1);
    endcase
    wait_cycles(12);
    ready_log_on = 0;
    u_axil.b_delay = 0;
    u_axil.max_delay = saved;
    expect_at_least({what, ": cycles from acceptance to response"},
                    longint'(u_axil.response_cycle - u_axil.accept_cycle), 40);
    expect_ready(what, u_axil.accept_cycle - 8, u_axil.response_cycle + 8, takes_effect,
                 u_axil.accept_cycle + 5);
  endtask

  task automatic ready_writes_body();
    /* verilator no_inline_task */
    int round;
    round = int'(cur.round_start);

    // no round opened since the restart, so the swap completes at once
    ready_write_trial("swap with no round opened", 0, 1);
    env_wait_swap_done(100);

    // every round handed over, so the round condition holds at once
    for (int r = 0; r < 3; r++) begin
      send_round(round++, 1'b0, $urandom_range(8, 0));
      pace();
    end
    env_wait_accepted(-1);
    wait_cycles(300);
    ready_write_trial("swap with every round handed over", 0, 1);
    env_wait_swap_done(2_000);

    // a round held open on one feedline keeps the swap pending, and a
    // second request is refused and takes no effect
    window_after(0, 0, tone_mask(0, 1'b0), round, 1'b0, 0);
    env_wait_accepted(0);
    wait_cycles(20);
    ready_write_trial("swap pending behind an open round", 0, 1);
    ready_write_trial("second swap while one is pending", 2, 0);
    ready_write_trial("counter clear while enabled", 1, 0);
    ready_write_trial("ENABLE written again", 3, 0);
    env_wait_swap_done(20_000);
    round++;
    for (int r = 0; r < 3; r++) begin
      send_round(round++, 1'b0, $urandom_range(8, 0));
      pace();
    end
  endtask

  task automatic test_adc_ready_writes();
    zq_adc_setup_t setup;
    setup = env_default_setup();
    setup.timeout = 1500;
    begin_run(setup);
    ready_writes_body();
    drain_all();
  endtask

  // GRANT ORDER AFTER A RESTART
  // Traffic on feedline 1 alone leaves both round-robin pointers there. After
  // a restart they point at feedline 3 again, so window triggers accepted in
  // one cycle c on all four feedlines are granted f0 t0, f1 t0, f2 t0, f3 t0,
  // f0 t1 and so on from cycle c + 2: tone t of feedline f has shot 4t + f.
  // OVERRUN triggers accepted together in cycle c2 follow the same order from
  // shot 32, and with no window record entering the lanes then, each record
  // is on fb_o 25 cycles after its grant (3 + 1 to leave the tagger, 1 to
  // enter the lane, 19 + 1 through it).
  task automatic restart_order_body();
    /* verilator no_inline_task */
    longint unsigned c, c2, last_sample, expected_cycle;
    longint unsigned start[Feedlines];
    int rs, f, t, from, checked;
    int unsigned expected_shot;
    bit ok;
    rs = int'(cur.round_start);

    // both pointers left at feedline 1
    window_after(1, 0, 8'hff, rs, 1'b0, 0);
    env_wait_accepted(1);
    wait_cycles(40);
    overrun_into(1, 4 * int'(cycle - plan_last[1]) + 40, 8'hff, rs, 1'b0, 0, ok);
    if (!ok) env_fail("test: no OVERRUN trigger placed on feedline 1");
    env_wait_accepted(1);
    wait_cycles(100);
    env_enable(1'b0);
    env_wait_drained(50_000);
    try_restart(ok);
    if (!ok) env_fail("test: RESTART refused once drained");
    env_enable(1'b1);

    // window triggers of a final round in one cycle, OVERRUN triggers of the
    // next round in one cycle while the windows run
    from = env_fb_log.size();
    c = cycle + 10;
    c2 = c + 100;
    for (int g = 0; g < Feedlines; g++) begin
      env_trigger(g, $urandom_range(3, 0), 8'hff, rs, 1'b1, $urandom_range(3, 0), c);
      env_trigger(g, $urandom_range(3, 0), 8'hff, rs + 1, 1'b1, $urandom_range(3, 0), c2);
    end
    env_wait_accepted(-1);
    foreach (start[g]) start[g] = 0;
    foreach (env_trig_log[k]) begin
      if (env_trig_log[k].cycle == c) start[env_trig_log[k].f] = env_trig_log[k].s;
      else if (env_trig_log[k].cycle == c2 && !env_trig_log[k].overrun)
        env_fail($sformatf("test: trigger of feedline %0d in cycle %0d not OVERRUN",
                           env_trig_log[k].f, c2));
    end
    foreach (start[g])
      if (start[g] == 0)
        env_fail($sformatf("test: window trigger of feedline %0d not accepted in cycle %0d", g, c));
    wait_until(c + 480);

    checked = 0;
    for (int k = from; k < env_fb_log.size(); k++) begin
      f = int'(env_fb_log[k].rec.channel) / Tones;
      t = int'(env_fb_log[k].rec.channel) % Tones;
      if (env_fb_log[k].rec.round == 16'(rs)) begin
        expected_shot = 4 * t + f;
        last_sample = (start[f] + longint'(window_len(f)) - 1) / 4;
        expected_cycle = last_sample + longint'(ZqAdcFbLatency) + longint'(t);
        if (env_fb_log[k].rec.status != ZqStNormal)
          env_fail($sformatf("test: window record of channel %0d has status %0d",
                             env_fb_log[k].rec.channel, env_fb_log[k].rec.status));
      end else if (env_fb_log[k].rec.round == 16'(rs + 1)) begin
        expected_shot = 32 + 4 * t + f;
        expected_cycle = c2 + 2 + 4 * t + f + 25;
        if (env_fb_log[k].rec.status != ZqStOverrun)
          env_fail($sformatf("test: OVERRUN record of channel %0d has status %0d",
                             env_fb_log[k].rec.channel, env_fb_log[k].rec.status));
      end else begin
        continue;
      end
      checked++;
      if (env_fb_log[k].rec.shot != expected_shot)
        env_fail($sformatf("test: round %0d channel %0d has shot %0d, expected %0d",
                           env_fb_log[k].rec.round, env_fb_log[k].rec.channel,
                           env_fb_log[k].rec.shot, expected_shot));
      if (env_fb_log[k].cycle != expected_cycle)
        env_fail($sformatf("test: round %0d channel %0d on fb_o in cycle %0d, expected %0d",
                           env_fb_log[k].rec.round, env_fb_log[k].rec.channel,
                           env_fb_log[k].cycle, expected_cycle));
    end
    expect_equal("records of the two rounds after the restart", checked, 64);
  endtask

  task automatic test_adc_restart_order();
    zq_adc_setup_t setup;
    setup = env_default_setup();
    for (int f = 0; f < Feedlines; f++) set_window(setup, f, 4, 300, $urandom_range(7, 0));
    setup.timeout = timeout_for(setup, 200);
    begin_run(setup);
    restart_order_body();
    drain_all();
  endtask

  // COUNT OF STRAY LEAD ENTRIES
  // Tone 0 of the test feedline is unmapped, so the lead entry of a trigger
  // of every tone is tone 1, and a trigger of tone 0 alone has none. Each
  // step is one zero-gap window and an OUT_OF_STEP read more than 8 cycles
  // after the grant of its lead entry.
  task automatic stray_step(input int f, input int mask, input int round, input bit set,
                            input string what);
    /* verilator no_inline_task */
    longint unsigned s;
    logic [31:0] value;
    place(f, plan_end[f], mask, round, 1'b0, 0, s);
    wait_until(plan_last[f] + 26);
    out_of_step_read(value);
    expect_equal({"OUT_OF_STEP ", what}, longint'(value), set ? longint'(1 << f) : 0);
  endtask

  task automatic strays(input int f, input int count, input int late, input bit last_sets,
                        input string what);
    /* verilator no_inline_task */
    for (int n = 1; n <= count; n++)
      stray_step(f, 8'hff, late, last_sets && n == count,
                 $sformatf("after %0d stray lead entries %s", n, what));
  endtask

  task automatic stray_count_body(input int f);
    /* verilator no_inline_task */
    logic [31:0] value;
    int rs, late;
    bit ok;
    rs = int'(cur.round_start);
    late = rs - 40;

    // only lead entries count, and triggers with none leave the count alone
    strays(f, 15, late, 0, "from the restart");
    for (int n = 0; n < 4; n++) stray_step(f, 8'h01, late, 0, "after triggers of unmapped tone 0");
    stray_step(f, 8'hff, late, 1, "after the 16th stray lead entry");

    // a NORMAL lead entry of the feedline sets the count to 0
    out_of_step_clear(1 << f);
    strays(f, 15, late, 0, "after a clear");
    stray_step(f, 8'hfe, rs + 1, 0, "after a NORMAL lead entry");
    strays(f, 16, late, 1, "after a NORMAL lead entry");

    // so does the lead entry of an OVERRUN trigger that the rules make NORMAL
    out_of_step_clear(1 << f);
    strays(f, 15, late, 0, "after a second clear");
    overrun_into(f, 4 * int'(cycle - plan_last[f]) + 16, 8'hff, rs + 2, 1'b0, 0, ok);
    if (!ok) env_fail("test: no OVERRUN trigger placed");
    env_wait_accepted(f);
    wait_cycles(26);
    out_of_step_read(value);
    expect_equal("OUT_OF_STEP after an OVERRUN trigger of an open round", longint'(value), 0);
    strays(f, 16, late, 1, "after an OVERRUN trigger of an open round");

    // a restart sets the count to 0 and keeps the bit
    out_of_step_clear(1 << f);
    strays(f, 10, late, 0, "before a restart");
    env_wait_accepted(-1);
    env_enable(1'b0);
    env_wait_drained(50_000);
    try_restart(ok);
    if (!ok) env_fail("test: RESTART refused once drained");
    env_enable(1'b1);
    strays(f, 16, late, 1, "after the restart");
    env_wait_accepted(-1);
    env_enable(1'b0);
    env_wait_drained(50_000);
    try_restart(ok);
    if (!ok) env_fail("test: RESTART refused once drained");
    out_of_step_read(value);
    expect_equal("OUT_OF_STEP after a restart", longint'(value), longint'(1 << f));
    env_enable(1'b1);
  endtask

  task automatic test_adc_stray_count();
    zq_adc_setup_t setup;
    logic [31:0] value;
    int f, index;
    f = $urandom_range(Feedlines - 1, 0);
    setup = env_default_setup();
    index = 0;
    for (int c = 0; c < Channels; c++) begin
      setup.map[c] = '0;
      if (c == 8 * f) continue;
      setup.map[c] = map_word(ZqRoleCheck, index, c + 100);
      index++;
    end
    for (int g = 0; g < Feedlines; g++) set_window(setup, g, 4, 60, $urandom_range(31, 0));
    setup.timeout = 600;
    begin_run(setup);
    env_set_tready(SinkAlways);
    stray_count_body(f);
    drain_all();

    // reset clears the bit
    env_reset(8);
    out_of_step_read(value);
    expect_equal("OUT_OF_STEP after reset", longint'(value), 0);
  endtask

  // DRAIN WITH RECORDS IN FLIGHT
  // Windows of 4,800 samples on every feedline, OVERRUN triggers of eight
  // tones held on every feedline near their end, and ENABLE cleared before
  // the windows end. The OVERRUN entries, one grant per cycle over the four
  // feedlines, reach fb_o long after the window records. STATUS polled
  // meanwhile must not show DRAINED while any record is still to reach fb_o
  // (a read accepted in R shows cycle R + 2; two cycles of margin are left
  // for the register's own stage), a static write then is refused and
  // counted, and once drained the same write is taken.
  task automatic drain_busy_body();
    /* verilator no_inline_task */
    longint unsigned c, last_fb, last_window_fb, write_at;
    longint unsigned polled[$];
    bit drained[$];
    logic [31:0] status;
    logic [1:0] resp, write_resp;
    int rs, early, between;
    bit written;
    rs = int'(cur.round_start);
    c = cycle + 10;
    for (int f = 0; f < Feedlines; f++)
      env_trigger(f, $urandom_range(3, 0), 8'hff, rs, 1'b1, $urandom_range(3, 0), c);
    wait_until(c + 1100);
    for (int f = 0; f < Feedlines; f++)
      env_flood(f, 60, $urandom_range(3, 0), 8'hff, rs + 1, 1'b1, $urandom_range(3, 0));
    wait_cycles(20);
    env_enable(1'b0);
    if (cycle >= c + 1190) env_fail("test: ENABLE cleared after the windows ended");

    written = 0;
    write_at = 0;
    write_resp = ZqRespOkay;
    do begin
      reg_read(ZqRegStatus, status);
      polled.push_back(u_axil.read_accept_cycle);
      drained.push_back(status[1]);
      if (!written && cycle > c + 1300 && !status[1]) begin
        u_axil.write(ZqRegFeedlineBase, feedline_word(cur.decim[0], cur.boxcars[0], cur.align[0]),
                     write_resp);
        write_at = u_axil.accept_cycle;
        written = 1;
      end
      wait_cycles($urandom_range(12, 4));
    end while (!status[1] && cycle < c + 30_000);
    if (!status[1]) env_fail("test: not drained 28,000 cycles after the windows");

    last_fb = 0;
    last_window_fb = 0;
    foreach (env_fb_log[k]) begin
      if (env_fb_log[k].cycle > last_fb) last_fb = env_fb_log[k].cycle;
      if (env_fb_log[k].rec.status != ZqStOverrun && env_fb_log[k].cycle > last_window_fb)
        last_window_fb = env_fb_log[k].cycle;
    end
    early = 0;
    between = 0;
    foreach (polled[k]) begin
      if (polled[k] + 2 + 2 < last_fb && drained[k]) begin
        if (early == 0)
          env_fail($sformatf("test: STATUS read in cycle %0d shows DRAINED, the last record reaches fb_o in %0d",
                             polled[k], last_fb));
        early++;
      end
      if (polled[k] > last_window_fb && polled[k] + 4 < last_fb) between++;
    end
    expect_at_least("STATUS reads between the last window record and the last OVERRUN record",
                    between, 4);
    if (!written) env_fail("test: no static write while records were in flight");
    else if (write_at + 4 < last_fb) begin
      if (write_resp == ZqRespOkay)
        env_fail($sformatf("test: FEEDLINE write accepted in cycle %0d taken, the last record reaches fb_o in %0d",
                           write_at, last_fb));
      else env_refused++;
    end else begin
      env_fail("test: the static write came after the last record; the test needs more OVERRUN entries");
      if (write_resp != ZqRespOkay) env_refused++;
    end

    env_wait_drained(50_000);
    env_set_feedline(0, cur.decim[0], cur.boxcars[0], cur.align[0], resp);
    if (resp != ZqRespOkay) env_fail("test: FEEDLINE write refused once drained");
  endtask

  task automatic test_adc_drain_busy();
    zq_adc_setup_t setup;
    setup = env_default_setup();
    for (int f = 0; f < Feedlines; f++) set_window(setup, f, 4, 1200, $urandom_range(7, 0));
    setup.timeout = timeout_for(setup, 200);
    begin_run(setup);
    env_set_tready(SinkAlways);
    drain_busy_body();
  endtask

  // RESTART AGAINST THE HIGHEST ROUND AND A PENDING FAR ENTRY
  // Ten rounds, then a far trigger of one tone, which becomes its feedline's
  // pending entry. Once drained, ROUND_START is set five rounds behind the
  // window base, and one CTRL write restarts and enables the block (the
  // restart comes first, while drained). The restart clears the highest round,
  // so a swap then takes R_swap = ROUND_START and completes at once, and it
  // clears the pending entry, so a far trigger of the same round does not
  // resynchronise. A far trigger of the next round then pairs with it.
  task automatic restart_swap_body();
    /* verilator no_inline_task */
    logic [31:0] value, swaps_before, status;
    logic [1:0] resp;
    int rs, f, bank_before, start, far_round;
    bit ok;
    rs = int'(cur.round_start);
    f = $urandom_range(Feedlines - 1, 0);
    for (int r = 0; r < 10; r++) begin
      send_round(rs + r, 1'b0, $urandom_range(8, 0));
      pace();
    end
    far_round = rs + 110;
    window_after(f, 0, 8'h01, far_round, 1'b0, 0);
    env_wait_accepted(-1);
    wait_cycles(200);
    env_enable(1'b0);
    env_wait_drained(50_000);
    reg_expect(ZqRegWindow, 32'(16'(rs + 10)), 32'h0000_ffff);

    start = rs + 5;
    env_checked_write(ZqRegRoundStart, 32'(16'(start)), 0, resp);
    if (resp != ZqRespOkay) env_fail("test: ROUND_START refused once drained");
    zqma_write_round_start(32'(16'(start)));
    env_setup.round_start = 16'(start);
    cur.round_start = 16'(start);
    may_accept = 1;
    ctrl_write(ZqRegCtrl, 32'h3, resp);
    if (resp != ZqRespOkay) begin
      env_fail("test: RESTART with ENABLE refused once drained");
      may_accept = 0;
    end else begin
      env_note_restart();
      env_enabled = 1;
      zqma_enable(1);
    end
    read_status(status);
    if (!status[0]) env_fail($sformatf("test: STATUS 0x%08h after RESTART with ENABLE", status));
    reg_expect(ZqRegWindow, {16'(start), 16'(start)});

    // the swap right after the restart
    counter_value(ZqCntSwaps, swaps_before);
    active_bank(bank_before);
    env_swap(ok);
    if (!ok) env_fail("test: swap refused with none pending");
    expect_equal("R_SWAP of a swap after the restart", longint'(env_last_r_swap()),
                 longint'(16'(start)));
    read_status(status);
    if (status[2] || int'(status[3]) == bank_before)
      env_fail($sformatf("test: STATUS 0x%08h after a swap with no round opened since the restart",
                         status));
    counter_value(ZqCntSwaps, value);
    expect_equal("CNT_SWAPS after the swap", longint'(value - swaps_before), 1);

    // the pending entry went with the restart
    window_after(f, 0, 8'h01, far_round, 1'b0, 0);
    env_wait_accepted(f);
    wait_cycles(120);
    counter_value(ZqCntResync, value);
    expect_equal("CNT_RESYNC after a far trigger of the round pending before the restart",
                 longint'(value), 0);
    reg_expect(ZqRegWindow, 32'(16'(start)), 32'h0000_ffff);
    window_after(f, 0, 8'h01, far_round + 1, 1'b0, 0);
    env_wait_accepted(f);
    wait_cycles(120);
    counter_value(ZqCntResync, value);
    expect_equal("CNT_RESYNC after the second far trigger", longint'(value), 1);
    reg_expect(ZqRegWindow, 32'(16'(far_round + 2)), 32'h0000_ffff);
    for (int r = far_round + 2; r < far_round + 6; r++) begin
      send_round(r, 1'b0, $urandom_range(8, 0));
      pace();
    end
  endtask

  task automatic test_adc_restart_swap();
    zq_adc_setup_t setup;
    setup = env_default_setup();
    setup.timeout = 1500;
    begin_run(setup);
    env_set_tready(SinkAlways);
    restart_swap_body();
    drain_all();
  endtask

  // SHADOW WRITES REFUSED WHILE A SWAP IS PENDING
  // Known values go into both banks for one channel and one feedline of no
  // traffic: mixture words, K, output shift and one kernel tap. While a swap
  // is held pending by an old-bank window, writes of other values to each of
  // them are refused, PARAM words 0 to 2 included. The old bank, then the new
  // one, still reads the known values, and a later write of word 3 alone takes
  // words 0 to 2 from the last accepted writes, not from the refused ones.
  localparam int PendingChannel = 17;
  localparam int PendingFeedline = 2;
  localparam int PendingTap = 5;
  localparam int PendingTone = 1;

  task automatic pending_set_write(input int unsigned words[12], input int kernel_len,
                                   input int shift, input logic [31:0] tap);
    /* verilator no_inline_task */
    for (int s = 0; s < ZqStates; s++)
      for (int w = 0; w < 4; w++) begin
        env_write_ok(param_addr(PendingChannel, s, w), words[4*s+w]);
        zqma_write_param(PendingChannel, s, w, words[4*s+w]);
      end
    env_write_ok(ZqRegKernelLenBase + 16'(4 * PendingFeedline), 32'(kernel_len));
    void'(zqma_write_kernel_len(PendingFeedline, kernel_len));
    env_write_ok(ZqRegOutShiftBase + 16'(4 * PendingChannel), 32'(shift));
    void'(zqma_write_out_shift(PendingChannel, shift));
    kernel_select(PendingFeedline, PendingTap, PendingTone);
    env_write_ok(ZqRegKernelData, tap);
    zqma_write_tap(PendingFeedline, PendingTap, PendingTone, tap);
  endtask

  task automatic pending_set_expect(input int unsigned words[12], input int kernel_len,
                                    input int shift, input logic [31:0] tap, input string when);
    /* verilator no_inline_task */
    logic [31:0] data;
    for (int s = 0; s < ZqStates; s++)
      for (int w = 0; w < 4; w++) begin
        env_read_ok(param_addr(PendingChannel, s, w), data);
        if (data != words[4*s+w])
          env_fail($sformatf("test: %s: PARAM channel %0d state %0d word %0d reads 0x%08h, expected 0x%08h",
                             when, PendingChannel, s, w, data, words[4*s+w]));
      end
    env_read_ok(ZqRegKernelLenBase + 16'(4 * PendingFeedline), data);
    expect_equal({when, ": KERNEL_LEN"}, longint'(data), kernel_len);
    env_read_ok(ZqRegOutShiftBase + 16'(4 * PendingChannel), data);
    expect_equal({when, ": OUT_SHIFT"}, longint'(data), shift);
    kernel_select(PendingFeedline, PendingTap, PendingTone);
    env_read_ok(ZqRegKernelData, data);
    if (data != tap)
      env_fail($sformatf("test: %s: KERNEL_DATA reads 0x%08h, expected 0x%08h", when, data, tap));
  endtask

  task automatic pending_writes_body();
    /* verilator no_inline_task */
    int unsigned old_words[12], new_words[12], refused_words[12];
    logic [31:0] data, refused_before, status, old_tap, new_tap, word3;
    int old_len, new_len, old_shift, new_shift, bank, refusals;
    bit ok;
    void'(zqm_gen_channel(64'($urandom), PendingChannel, 3, 4.0, old_words));
    void'(zqm_gen_channel(64'($urandom), PendingChannel, 3, 8.0, new_words));
    foreach (refused_words[k]) refused_words[k] = $urandom;
    old_len = $urandom_range(256, 1);
    new_len = 1 + (old_len + $urandom_range(254, 1)) % 256;
    old_shift = $urandom_range(47, 0);
    new_shift = (old_shift + $urandom_range(46, 1)) % 48;
    old_tap = $urandom;
    new_tap = ~old_tap;

    // the old values through a swap that completes at once, then the new ones
    active_bank(bank);
    pending_set_write(old_words, old_len, old_shift, old_tap);
    env_swap(ok);
    if (!ok) env_fail("test: swap refused with none pending");
    env_wait_swap_done(100);
    pending_set_write(new_words, new_len, new_shift, new_tap);
    pending_set_expect(new_words, new_len, new_shift, new_tap, "shadow bank as written");

    // an old-bank window holds the next swap pending
    window_after(0, 0, tone_mask(0, 1'b0), int'(cur.round_start), 1'b0, 0);
    env_wait_accepted(0);
    wait_cycles(20);
    counter_value(ZqCntRefused, refused_before);
    env_swap(ok);
    if (!ok) env_fail("test: swap refused with none pending");
    read_status(status);
    if (!status[2]) env_fail("test: swap complete with an old-bank window running");

    refusals = 0;
    for (int s = 0; s < ZqStates; s++)
      for (int w = 0; w < 4; w++) begin
        reg_write(param_addr(PendingChannel, s, w), refused_words[4*s+w], ZqRespSlverr);
        refusals++;
      end
    reg_write(ZqRegKernelLenBase + 16'(4 * PendingFeedline), 32'(1 + old_len % 256), ZqRespSlverr);
    reg_write(ZqRegOutShiftBase + 16'(4 * PendingChannel), 32'((old_shift + 1) % 48), ZqRespSlverr);
    kernel_select(PendingFeedline, PendingTap, PendingTone);
    reg_write(ZqRegKernelData, old_tap ^ 32'h0101_0101, ZqRespSlverr);
    reg_read(ZqRegKernelData, data, ZqRespSlverr);
    if (data != 0) env_fail("test: refused KERNEL_DATA read returns data");
    reg_read(param_addr(PendingChannel, 1, 2), data, ZqRespSlverr);
    if (data != 0) env_fail("test: refused PARAM read returns data");
    refusals += 5;
    env_refused += refusals;
    read_status(status);
    if (!status[2])
      env_fail("test: the refusals outlasted the pending swap; the test needs a longer window");
    counter_value(ZqCntRefused, data);
    expect_equal("CNT_REFUSED after the refused shadow accesses", longint'(data - refused_before),
                 refusals);

    // the old bank is the shadow once the swap completes
    env_wait_swap_done(5_000);
    pending_set_expect(old_words, old_len, old_shift, old_tap, "old bank after the refusals");

    // word 3 alone takes words 0 to 2 from the last accepted writes
    word3 = {12'd0, 20'($urandom)};
    env_write_ok(param_addr(PendingChannel, 1, 3), word3);
    zqma_write_param(PendingChannel, 1, 3, word3);
    old_words[4] = new_words[8];
    old_words[5] = new_words[9];
    old_words[6] = new_words[10];
    old_words[7] = word3;
    pending_set_expect(old_words, old_len, old_shift, old_tap, "after a write of word 3 alone");

    // and the new bank once it is the shadow again
    wait_cycles(200);
    env_swap(ok);
    if (!ok) env_fail("test: swap refused with none pending");
    env_wait_swap_done(5_000);
    pending_set_expect(new_words, new_len, new_shift, new_tap, "new bank after the refusals");
  endtask

  task automatic test_adc_pending_writes();
    zq_adc_setup_t setup;
    setup = env_default_setup();
    set_window(setup, 0, 4, 1200, 0);
    setup.timeout = timeout_for(setup, 100);
    begin_run(setup);
    pending_writes_body();
    drain_all();
  endtask
