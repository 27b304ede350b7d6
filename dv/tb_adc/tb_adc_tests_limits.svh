  // KERNEL OF 256 TAPS
  // Two feedlines hold a kernel of 256 taps in the active bank, every tap of
  // its own value, and run windows that reach every tap: 1,200 boxcars of 4
  // samples, which read tap 255 from boxcar 255 on, and 256 boxcars of 16
  // samples, one tap each. The other bank and the other feedlines keep short
  // kernels. Both banks hold the same mixtures, which the generator's traces
  // follow, and most channels get a fitted LLR scale, so that many LLRs stay
  // short of saturation and the model's compare of every LLR sees the
  // window's point. The moments, which sum the I and Q of every labelled
  // record, are compared at the end.
  task automatic test_adc_kernel_256();
    zq_adc_setup_t setup;
    logic [31:0] status;
    int long_f[2];
    int rounds, bank, records, unsaturated;
    setup = env_default_setup();
    all_checks(setup);
    long_f[0] = $urandom_range(Feedlines - 1, 0);
    long_f[1] = (long_f[0] + $urandom_range(Feedlines - 1, 1)) % Feedlines;
    for (int f = 0; f < Feedlines; f++) set_window(setup, f, 4, 60 + 8 * f, $urandom_range(31, 0));
    set_window(setup, long_f[0], 4, 1200, $urandom_range(31, 0));
    set_window(setup, long_f[1], 16, 256, $urandom_range(31, 0));
    setup.same_banks = 1;
    setup.kernel_mode = 1;
    for (int f = 0; f < Feedlines; f++) begin
      setup.kernel_len[0][f] = $urandom_range(8, 1);
      setup.kernel_len[1][f] = $urandom_range(8, 1);
    end

    // bank 1 is the active bank after the set-up
    setup.kernel_len[1][long_f[0]] = 256;
    setup.kernel_len[1][long_f[1]] = 256;
    setup.timeout = timeout_for(setup, 400);
    env_fit_scale_percent = 75;
    begin_run(setup);
    read_status(status);
    bank = int'(status[3]);
    expect_equal("active bank after the set-up", bank, 1);

    rounds = plusarg_or("rounds", 12);
    for (int r = 0; r < rounds; r++) begin
      send_round(int'(cur.round_start) + r, 1'b0, $urandom_range(40, 0));
      pace();
    end
    drain_all();
    expect_placed();
    expect_equal("feedback records", longint'(all_records()), longint'(planned_records));
    expect_equal("frames", longint'(env_frames), rounds);

    // every record of the long feedlines classified on the bank of 256 taps
    foreach (long_f[i]) begin
      records = 0;
      unsaturated = 0;
      foreach (env_fb_log[k]) begin
        if (env_fb_log[k].f != long_f[i]) continue;
        records++;
        if (env_fb_log[k].rec.erasure || int'(env_fb_log[k].rec.bank) != bank)
          env_fail($sformatf("test: feedline %0d round %0d channel %0d: erasure %0d, bank %0d",
                             long_f[i], env_fb_log[k].rec.round, env_fb_log[k].rec.channel,
                             env_fb_log[k].rec.erasure, env_fb_log[k].rec.bank));
        if (env_fb_log[k].rec.llr != ZqLlrMax && env_fb_log[k].rec.llr != ZqLlrMin)
          unsaturated++;
      end
      expect_equal($sformatf("records of feedline %0d (K 256)", long_f[i]), records,
                   Tones * rounds);
      $display("feedline %0d, D %0d, B %0d, K 256: %0d records, %0d with an LLR short of saturation",
               long_f[i], cur.decim[long_f[i]], cur.boxcars[long_f[i]], records, unsaturated);
      expect_at_least($sformatf("LLRs short of saturation on feedline %0d", long_f[i]),
                      unsaturated, 1);
    end
    env_stats_compare();
  endtask

  // DEPTH DROP AT DEPTH 16
  // The decoder is stalled while complete rounds arrive, every one a frame
  // of the same length. The 128-beat output takes the frames that fit
  // whole, the emitter holds at most one more, and 16 rounds wait; every
  // further round drops the oldest waiting one. While the decoder is still
  // stalled, CNT_DROPPED_ROUNDS must give the rounds beyond those. Once it
  // is ready, the kept rounds leave as frames and the dropped ones inside
  // gap frames, in round order, the frame after a gap frame has every
  // detector erased (and one after a detector frame has not), and
  // CNT_FRAMES, CNT_GAP_FRAMES and CNT_DROPPED_ROUNDS move by what the
  // decoder received. The second pass has final rounds among them.
  typedef struct {
    int kind;
    logic [15:0] round;
    bit erased;  // every detector entry erased
  } limits_frame_t;

  limits_frame_t limits_frames[$];
  limits_frame_t limits_frame;
  bit limits_watch = 0;
  int limits_beat = 0;

  function automatic void limits_on_beat(input logic [63:0] tdata, input bit tlast);
    zq_header_t header;
    zq_entry_t entry;
    int index;
    if (limits_beat == 0) begin
      header = tdata[31:0];
      limits_frame.kind = int'(header.kind);
      limits_frame.round = header.round;
      limits_frame.erased = 1'b1;
    end
    for (int slot = (limits_beat == 0) ? 2 : 0; slot < 4; slot++) begin
      index = 4 * limits_beat + slot - 2;
      entry = tdata[16*slot+:16];
      if (limits_frame.kind != ZqFrameGap && index < check_count() &&
          (!entry.erasure || entry.value != 0))
        limits_frame.erased = 1'b0;
    end
    limits_beat++;
    if (tlast || limits_frame.kind == ZqFrameGap) begin
      limits_frames.push_back(limits_frame);
      limits_beat = 0;
    end
  endfunction

  task automatic depth_16_pass(input int rounds, input bit finals, inout int round);
    logic [31:0] frames_before, gaps_before, dropped_before, value;
    int beats, fit, dropped, kept, first_frame, first_log, gap_rounds, frames, gaps, after_gap;
    logic [15:0] first;
    beats = (check_count() + 2 + 3) / 4;
    fit = int'(ZqCfgAdc.out_fifo_depth) / beats;
    counter_value(ZqCntFrames, frames_before);
    counter_value(ZqCntGapFrames, gaps_before);
    counter_value(ZqCntDroppedRounds, dropped_before);
    first_frame = limits_frames.size();
    first_log = env_frame_log.size();
    first = 16'(round);

    // complete rounds behind a stalled decoder
    env_set_tready(SinkNever);
    for (int r = 0; r < rounds; r++) begin
      send_round(round++, finals && r % 4 == 3, $urandom_range(12, 0));
      pace();
    end
    env_wait_accepted(-1);
    wait_cycles(800);
    counter_value(ZqCntDroppedRounds, value);
    dropped = int'(value - dropped_before);
    kept = rounds - dropped;
    if (kept < int'(cur.depth) + fit || kept > int'(cur.depth) + fit + 1)
      env_fail($sformatf("test: %0d of %0d rounds kept behind the stalled decoder, expected DEPTH %0d plus the %0d frames that fit the output, plus at most one being emitted",
                         kept, rounds, cur.depth, fit));

    // the decoder ready again
    env_set_tready(SinkAlways);
    wait_cycles(1500);
    frames = 0;
    gaps = 0;
    gap_rounds = 0;
    for (int k = first_log; k < env_frame_log.size(); k++) begin
      if (env_frame_log[k].kind == ZqFrameGap) begin
        gaps++;
        gap_rounds += env_frame_log[k].rounds;
        expect_equal($sformatf("rounds named by the gap frame from round %0d", env_frame_log[k].round),
                     env_frame_log[k].rounds,
                     int'(16'(env_frame_log[k].last - env_frame_log[k].round)) + 1);
      end else begin
        frames++;
      end
    end
    expect_equal("frames of the stalled rounds", frames, kept);
    expect_equal("rounds in gap frames", gap_rounds, dropped);
    expect_at_least("gap frames", gaps, 1);
    after_gap = 0;
    for (int k = first_frame + 1; k < limits_frames.size(); k++) begin
      if (limits_frames[k-1].kind == ZqFrameGap && limits_frames[k].kind != ZqFrameGap) begin
        after_gap++;
        if (!limits_frames[k].erased)
          env_fail($sformatf("test: frame of round %0d follows a gap frame with a detector not erased",
                             limits_frames[k].round));
      end
      if (limits_frames[k-1].kind == ZqFrameDetector && limits_frames[k].kind == ZqFrameDetector &&
          limits_frames[k].erased)
        env_fail($sformatf("test: frame of round %0d follows a detector frame with every detector erased",
                           limits_frames[k].round));
    end
    expect_at_least("frames after a gap frame", after_gap, 1);
    counter_value(ZqCntFrames, value);
    expect_equal("CNT_FRAMES of the pass", longint'(value - frames_before), frames);
    counter_value(ZqCntGapFrames, value);
    expect_equal("CNT_GAP_FRAMES of the pass", longint'(value - gaps_before), gaps);
    counter_value(ZqCntDroppedRounds, value);
    expect_equal("CNT_DROPPED_ROUNDS of the pass", longint'(value - dropped_before), dropped);
    $display("DEPTH %0d: %0d rounds from %0d, %0d frames, %0d dropped in %0d gap frames",
             cur.depth, rounds, first, frames, dropped, gaps);
  endtask

  task automatic test_adc_depth_16();
    zq_adc_setup_t setup;
    logic [31:0] value;
    int round, first, rounds;
    setup = env_default_setup();
    all_checks(setup);
    for (int f = 0; f < Feedlines; f++) set_window(setup, f, 4, 60, $urandom_range(31, 0));
    setup.depth = 16;
    setup.timeout = timeout_for(setup, 400);
    begin_run(setup);
    limits_frames.delete();
    limits_beat = 0;
    limits_watch = 1;
    first = int'(cur.round_start);
    round = first;
    rounds = plusarg_or("rounds", 44);
    depth_16_pass(rounds, 1'b0, round);
    depth_16_pass(rounds, 1'b1, round);
    drain_all();
    limits_watch = 0;
    expect_placed();
    expect_equal("feedback records", longint'(all_records()), longint'(planned_records));
    expect_round_order(16'(first), 16'(round));
    counter_value(ZqCntTimeout, value);
    expect_equal("CNT_TIMEOUT", longint'(value), 0);
    counter_value(ZqCntDiscarded, value);
    expect_equal("CNT_DISCARDED", longint'(value), 0);
    env_check_counters();
  endtask

  // SWAP WHILE THE TAGGER HOLDS A ROUND
  // The four triggers of a round come 80 to 120 cycles apart, on the
  // feedlines in a random order, and a swap is requested while they arrive.
  // A pass aims the request at one of four places:
  //   0  midway between two triggers, so the round is open at the tagger
  //   1  as 0, with the first feedline's trigger of the next round accepted
  //      before the request, so both rounds are open
  //   2  within four cycles of the round's first trigger
  //   3  within four cycles of its second or third trigger
  // R_SWAP is one past the newest round accepted before the request, exactly
  // so in passes 0, 1 and 3, and this round or the next in pass 2. Every
  // record of a round below R_SWAP, also of the triggers accepted after the
  // request, takes the old bank, and every later one the new bank. The banks
  // differ in mixtures, taps, K and output shifts. A trigger planned for the
  // cycle in which the request takes effect waits a cycle, so the triggers
  // are not held to their planned cycles.
  task automatic test_adc_swap_mid_round();
    zq_adc_setup_t setup;
    logic [31:0] value;
    longint unsigned at[Feedlines], aim, accepted, response, first_acc, last_acc;
    longint unsigned placed;
    int order[$];
    int round, met, first, passes, kind, old_bank, from, spacing, ahead, old_records;
    bit ok;
    setup = env_default_setup();
    all_checks(setup);
    for (int f = 0; f < Feedlines; f++) set_window(setup, f, 4, 60 + 6 * f, $urandom_range(31, 0));
    distinct_banks(setup);
    setup.timeout = timeout_for(setup, 1000);
    begin_run(setup);
    env_set_tready(SinkAlways);
    first = int'(cur.round_start);
    round = first;
    repeat (2) begin
      send_round(round++, 1'b0, $urandom_range(16, 0));
      pace();
    end

    passes = plusarg_or("passes", 6);
    for (int pass = 0; pass < passes; pass++) begin
      kind = (pass < 4) ? pass : 2 + pass % 2;
      ahead = (kind == 1) ? 1 : 0;
      env_load_shadow(64'($urandom));
      env_wait_accepted(-1);
      active_bank(old_bank);
      from = env_fb_log.size();
      met = round;

      // the round's triggers, and in pass kind 1 the next round on the first feedline
      order = '{0, 1, 2, 3};
      order.shuffle();
      spacing = $urandom_range(120, 80);
      for (int k = 0; k < Feedlines; k++) begin
        place(order[k], 4 * (cycle + 40 + longint'(spacing * k)) + longint'(cur.align[order[k]]) +
              longint'($urandom_range(3, 0)), 8'hff, round, 1'b0, $urandom_range(3, 0), placed);
        at[k] = planned[order[k]][$];
      end
      if (ahead != 0)
        window_after(order[0], $urandom_range(12, 0), 8'hff, round + 1, 1'b0, $urandom_range(3, 0));
      case (kind)
        0: aim = at[$urandom_range(Feedlines - 2, 0)] + longint'(spacing / 2);
        1: aim = at[$urandom_range(Feedlines - 2, 1)] + longint'(spacing / 2);
        2: aim = at[0] + longint'($urandom_range(8, 0)) - 4;
        default: aim = at[$urandom_range(2, 1)] + longint'($urandom_range(8, 0)) - 4;
      endcase

      // the request
      wait_until(aim - 2);
      env_swap(ok);
      if (!ok) env_fail("test: swap refused with none pending");
      accepted = u_axil.accept_cycle;
      response = u_axil.response_cycle;
      reg_read(ZqRegRSwap, value);
      if (kind == 2) begin
        if (value[15:0] != 16'(met) && value[15:0] != 16'(met + 1))
          env_fail($sformatf("test: R_SWAP %0d for a request at the first trigger of round %0d",
                             value[15:0], met));
      end else begin
        expect_equal("R_SWAP of a request that meets an open round", longint'(value[15:0]),
                     longint'(16'(met + 1 + ahead)));
      end

      // the rest of the rounds the request met, then two more
      if (ahead != 0)
        for (int f = 0; f < Feedlines; f++)
          if (f != order[0])
            window_after(f, $urandom_range(12, 0), 8'hff, round + 1, 1'b0, $urandom_range(3, 0));
      round += 1 + ahead;
      repeat (2) begin
        send_round(round++, 1'b0, $urandom_range(16, 0));
        pace();
      end
      env_wait_accepted(-1);
      env_wait_swap_done(20_000);
      wait_cycles(400);

      // outside pass kind 2 the request came between the round's first and last trigger
      first_acc = 0;
      last_acc = 0;
      foreach (env_trig_log[k])
        if (env_trig_log[k].trig.round == 16'(met)) begin
          if (first_acc == 0) first_acc = env_trig_log[k].cycle;
          last_acc = env_trig_log[k].cycle;
        end
      if (kind != 2 && !(accepted >= first_acc + 16 && response + 16 <= last_acc))
        env_fail($sformatf("test: the swap (cycles %0d to %0d) missed the open round, whose triggers came from cycle %0d to %0d",
                           accepted, response, first_acc, last_acc));

      // one bank per round, by R_SWAP
      expect_bank_split(from, value[15:0], !old_bank);
      old_records = 0;
      for (int k = from; k < env_fb_log.size(); k++)
        if (round_diff(env_fb_log[k].rec.round, value[15:0]) < 0 &&
            round_diff(env_fb_log[k].rec.round, 16'(met)) >= 0 &&
            int'(env_fb_log[k].rec.bank) == old_bank && env_fb_log[k].rec.status == ZqStNormal)
          old_records++;
      expect_equal("NORMAL records of the rounds the request met, on the old bank", old_records,
                   int'(round_diff(value[15:0], 16'(met))) * Channels);
    end
    drain_all();
    expect_equal("feedback records", longint'(all_records()), longint'(planned_records));
    expect_equal("frames", longint'(env_frames), round - first);
    expect_round_order(16'(first), 16'(round));
    expect_one_bank_per_round();
  endtask
