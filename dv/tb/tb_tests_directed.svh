  // HAND-WRITTEN PARAMETER SETS
  function automatic logic [31:0] param_word0(input int mu_i, input int mu_q);
    return {16'(mu_q), 16'(mu_i)};
  endfunction

  // One state: mean, diagonal factor m (LSB 2^-16 at shift 0) and k.
  function automatic void set_state(ref int unsigned words[12], input int state, input int mu_i,
                                    input int mu_q, input int m, input int k);
    words[4*state+0] = param_word0(mu_i, mu_q);
    words[4*state+1] = {16'd0, 16'(m)};
    words[4*state+2] = {11'd0, 5'd0, 16'(m)};
    words[4*state+3] = {12'd0, 20'(k)};
  endfunction

  // Channel fields A (state 0), B (state 0) and B (state 2).
  function automatic void set_fields(ref int unsigned words[12], input bit three_states,
                                     input bit leak_enable, input bit [2:0] bit_value,
                                     input int llr_scale, input int leak_threshold);
    words[2][31:21] = {6'd0, bit_value, leak_enable, three_states};
    words[3][31:20] = 12'(llr_scale);
    words[11][31:20] = 12'(leak_threshold);
  endfunction

  // Bank of every kept NORMAL record against the R_SWAP values: a record is
  // on the new bank once its round has reached the request's R_swap.
  function automatic void check_banks(input int first_bank, input logic [15:0] run_start,
                                      input logic [15:0] r_swaps[$]);
    int expected;
    foreach (fb_log[n]) begin
      if (fb_log[n].record.status != ZqStNormal) continue;
      expected = first_bank;
      foreach (r_swaps[s])
        if (round_diff(fb_log[n].record.round, run_start) >= round_diff(r_swaps[s], run_start))
          expected = 1 - expected;
      if (int'(fb_log[n].record.bank) != expected)
        fail($sformatf("round %0d record on bank %0d, R_swap rule gives %0d",
                       fb_log[n].record.round, fb_log[n].record.bank, expected));
    end
  endfunction

  function automatic tb_frame frame_of(input logic [15:0] round);
    foreach (frames[f])
      if (frames[f].kind != ZqFrameGap && frames[f].round == round) return frames[f];
    return null;
  endfunction

  // Every detector of the frame is erased with value 0.
  function automatic void expect_all_erased(input logic [15:0] round, input string why);
    tb_frame frame = frame_of(round);
    if (frame == null) begin
      fail($sformatf("no frame for round %0d (%s)", round, why));
      return;
    end
    for (int i = 0; i < check_count && i < frame.entries.size(); i++)
      if ((frame.entries[i] & 16'hfdff) != 16'h0100)
        fail($sformatf("round %0d detector %0d is 0x%04h, erased expected (%s)", round, i,
                       frame.entries[i], why));
  endfunction

  function automatic void expect_none_erased(input logic [15:0] round, input string why);
    tb_frame frame = frame_of(round);
    if (frame == null) begin
      fail($sformatf("no frame for round %0d (%s)", round, why));
      return;
    end
    foreach (frame.entries[i])
      if (frame.entries[i][8])
        fail($sformatf("round %0d entry %0d is erased (%s)", round, i, why));
  endfunction

  // TIES
  task automatic test_ties();
    int unsigned words[12];
    logic [63:0] points[$];
    bit is_tie[$];
    int ties = 0;
    int i, q;
    bit tie;
    logic [15:0] start = 16'd100;

    reset_block();
    plan_map(4, 0);
    set_static(4096, 16, start);
    // check 0: two states mirrored in I
    words = '{default: 0};
    set_state(words, 0, -100, 0, 4096, -5000);
    set_state(words, 1, 100, 0, 4096, -5000);
    set_fields(words, 0, 0, 3'b010, 1023, 0);
    load_params(check_channel[0], words);
    // check 1: mirrored in Q, bit values swapped
    words = '{default: 0};
    set_state(words, 0, 40, 150, 4096, 1234);
    set_state(words, 1, 40, -150, 4096, 1234);
    set_fields(words, 0, 0, 3'b001, 700, 0);
    load_params(check_channel[1], words);
    // check 2: three states, the third far away in group 1
    words = '{default: 0};
    set_state(words, 0, -80, -30, 4096, -2000);
    set_state(words, 1, 80, -30, 4096, -2000);
    set_state(words, 2, 30000, 30000, 4096, -2000);
    set_fields(words, 1, 0, 3'b110, 1023, 0);
    load_params(check_channel[2], words);
    // check 3: three states, the third far away in group 0, leakage on
    words = '{default: 0};
    set_state(words, 0, 0, 60, 4096, 0);
    set_state(words, 1, 0, -60, 4096, 0);
    set_state(words, 2, -30000, 30000, 4096, 0);
    set_fields(words, 1, 1, 3'b010, 1023, 0);
    load_params(check_channel[3], words);
    swap_now();
    restart_enable();
    keep_fb_log = 1;

    for (int r = 0; r < 150; r++) begin
      for (int k = 0; k < 4; k++) begin
        tie = $urandom_range(3, 0) != 0;
        case (k)
          0: begin
            i = tie ? 0 : ($urandom_range(1, 0) ? 1 : -1) * $urandom_range(3, 1);
            q = $urandom_range(600, 0) - 300;
          end
          1: begin
            i = $urandom_range(600, 0) - 300;
            q = tie ? 0 : ($urandom_range(1, 0) ? 1 : -1) * $urandom_range(3, 1);
          end
          2: begin
            i = tie ? 0 : ($urandom_range(1, 0) ? 1 : -1) * $urandom_range(3, 1);
            q = -30 + $urandom_range(200, 0) - 100;
          end
          default: begin
            i = $urandom_range(200, 0) - 100;
            q = tie ? 0 : ($urandom_range(1, 0) ? 1 : -1) * $urandom_range(3, 1);
          end
        endcase
        points.push_back(make_point(check_channel[k], start + 16'(r), 1'b0, i, q));
        is_tie.push_back(tie);
      end
    end
    push_points(points);
    finish_run();

    if (fb_log.size() != is_tie.size())
      fail($sformatf("%0d records for %0d points", fb_log.size(), is_tie.size()));
    foreach (fb_log[n]) begin
      if (n >= is_tie.size()) break;
      if (is_tie[n]) begin
        ties++;
        if (fb_log[n].record.llr != 0 || fb_log[n].record.hard != 0)
          fail($sformatf("tie on channel %0d at I %0d Q %0d gives LLR %0d hard %0d",
                         fb_log[n].point.channel, fb_log[n].point.i, fb_log[n].point.q,
                         fb_log[n].record.llr, fb_log[n].record.hard));
      end else if (fb_log[n].record.llr == 0) begin
        fail($sformatf("point off the tie on channel %0d at I %0d Q %0d gives LLR 0",
                       fb_log[n].point.channel, fb_log[n].point.i, fb_log[n].point.q));
      end
    end
    if (ties < 100) fail($sformatf("only %0d tie points", ties));
    expect_activity(600, 150);
  endtask

  // BOXPLUS WITH ERASURES
  // Rounds: 0 first after restart, 1 clean, 2 check 1 times out, 3 clean,
  // 4 check 2 leaks, 5 and 6 clean.
  function automatic logic [63:0] leak_point(input int channel, input logic [15:0] round,
                                             input bit want_leak, output bit found);
    int i, q, prepared, leak;
    found = 0;
    for (int tries = 0; tries < 5000; tries++) begin
      if (zqm_gen_shot(channel, i, q, prepared) != 0) break;
      void'(zqm_classify(chan_words[channel], i, q, leak));
      if (leak == int'(want_leak)) begin
        found = 1;
        return make_point(channel, round, 1'b0, i, q, prepared);
      end
    end
    return '0;
  endfunction

  task automatic test_boxplus_erasure();
    int unsigned words[12];
    logic [15:0] start;
    logic [63:0] points[$];
    logic [63:0] point;
    bit found;
    tb_frame frame;

    reset_block();
    start = 16'($urandom);
    plan_map(5, 0);
    set_static(300, 16, start);
    for (int k = 0; k < check_count; k++) begin
      // an odd seed turns leakage on for three states
      if (zqm_gen_channel(64'd7 + 2 * k, check_channel[k], (k == 2) ? 3 : 2, 4.0, words) != 0)
        fail("generator refused a channel");
      load_params(check_channel[k], words);
    end
    swap_now();
    restart_enable();

    for (int r = 0; r < 7; r++) begin
      for (int k = 0; k < check_count; k++) begin
        if (r == 2 && k == 1) continue;
        if (k == 2) begin
          point = leak_point(check_channel[k], start + 16'(r), r == 4, found);
          if (!found) fail($sformatf("no point with leak %0d found", r == 4));
          points.push_back(point);
        end else begin
          points.push_back(shot_point(check_channel[k], start + 16'(r), 1'b0));
        end
      end
      push_points(points);
      if (r == 2) begin
        u_source.wait_idle();
        wait_cycles(cfg_timeout + 200);
      end
    end
    finish_run();

    expect_all_erased(start, "first frame after restart");
    frame = frame_of(start + 16'd2);
    if (frame != null && frame.entries.size() == check_count) begin
      if (frame.entries[1] != 16'h0100)
        fail($sformatf("timed-out check gives 0x%04h", frame.entries[1]));
    end else fail("no frame for the round with a timeout");
    frame = frame_of(start + 16'd3);
    if (frame != null && frame.entries.size() == check_count) begin
      if (frame.entries[1] != 16'h0100)
        fail($sformatf("check after a timeout gives 0x%04h", frame.entries[1]));
    end else fail("no frame for the round after the timeout");
    frame = frame_of(start + 16'd4);
    if (frame != null && frame.entries.size() == check_count) begin
      if (frame.entries[2] != 16'h0300)
        fail($sformatf("leaked check gives 0x%04h", frame.entries[2]));
    end else fail("no frame for the round with a leak");
    frame = frame_of(start + 16'd5);
    if (frame != null && frame.entries.size() == check_count) begin
      if (frame.entries[2] != 16'h0100)
        fail($sformatf("check after a leak gives 0x%04h", frame.entries[2]));
    end else fail("no frame for the round after the leak");
    expect_none_erased(start + 16'd6, "clean round");
    expect_activity(34, 7);
  endtask

  // SWAP AFTER A RUN
  task automatic test_swap_after_run();
    logic [15:0] start;
    logic [15:0] r_swap;
    logic [15:0] none[$];
    logic [1:0] resp;
    logic [31:0] status;

    reset_block();
    start = 16'($urandom);
    bring_up(6, 2, 4096, 16, start, 64'($urandom), 2, 0.0);
    keep_fb_log = 1;

    // run 1 on bank 1; the swap follows its last round at once
    send_rounds(start, 30, 10);
    u_source.wait_idle();
    disable_block();
    load_generated(64'($urandom), 2, 0.0);
    request_swap(resp, r_swap);
    if (resp != ZqRespOkay) fail("swap refused");
    if (r_swap != start + 16'd30) fail($sformatf("R_SWAP %0d, expected %0d", r_swap, start + 30));
    drain();
    check_banks(1, start, none);
    wait_swap_done();
    read_status(status);
    if (status[3] != 1'b0) fail("bank 0 not active after the first swap");
    fb_log.delete();

    // run 2 on bank 0; the swap follows the drain
    restart_enable();
    send_rounds(start, 30, 10);
    drain();
    check_banks(0, start, none);
    fb_log.delete();
    load_generated(64'($urandom), 2, 0.0);
    request_swap(resp, r_swap);
    if (resp != ZqRespOkay) fail("swap refused");
    if (r_swap != start + 16'd30) fail($sformatf("R_SWAP %0d, expected %0d", r_swap, start + 30));
    wait_swap_done();

    // run 3 on bank 1
    restart_enable();
    send_rounds(start, 30, 10);
    finish_run();
    check_banks(1, start, none);
    if (swap_tally != 3) fail($sformatf("%0d swaps", swap_tally));
    expect_activity(90 * 6, 30);
  endtask

  // SWAP REQUESTS AROUND THE ENTRIES OF A ROUND
  task automatic test_swap_race();
    logic [15:0] start;
    logic [15:0] round;
    logic [15:0] r_swaps[$];
    logic [15:0] r_swap;
    logic [1:0] resp;
    int first_bank;

    reset_block();
    start = 16'($urandom);
    bring_up(8, 0, 100000, 16, start, 64'($urandom), 2, 0.0);
    first_bank = swap_bank;
    keep_fb_log = 1;
    u_source.gap_percent = 0;
    round = start;
    for (int trial = 0; trial < 40; trial++) begin
      wait_swap_done();
      wait_cycles(40);
      u_axil.max_delay = 3;
      load_generated(64'($urandom), 2, 0.0);
      u_axil.max_delay = 0;
      send_rounds(round, 6);
      round += 16'd6;
      wait_cycles(trial);
      request_swap(resp, r_swap);
      if (resp != ZqRespOkay) fail($sformatf("swap %0d refused", trial));
      else r_swaps.push_back(r_swap);
      u_source.wait_idle();
    end
    u_axil.max_delay = 3;
    finish_run();
    check_banks(first_bank, start, r_swaps);
    expect_activity(40 * 6 * 8, 200);
  endtask

  // SWAP IN THE MIDDLE OF A ROUND
  task automatic test_swap_mid_round();
    logic [15:0] start;
    logic [15:0] r_swap;
    logic [15:0] r_swaps[$];
    logic [63:0] points[$];
    logic [63:0] rest[$];
    logic [1:0] resp;
    logic [31:0] status;

    reset_block();
    start = 16'($urandom);
    bring_up(8, 2, 100000, 16, start, 64'($urandom), 2, 0.0);
    keep_fb_log = 1;
    load_generated(64'($urandom), 2, 0.0);
    send_rounds(start, 5);
    round_points(start + 16'd5, 1'b0, points);
    for (int k = 4; k < points.size(); k++) rest.push_back(points[k]);
    points = points[0:3];
    push_points(points);
    u_source.wait_idle();
    wait_cycles(40);
    request_swap(resp, r_swap);
    if (resp != ZqRespOkay) fail("swap refused");
    if (r_swap != start + 16'd6) fail($sformatf("R_SWAP %0d, expected %0d", r_swap, start + 6));
    read_status(status);
    if (!status[2]) fail("swap not pending while its round is open");
    push_points(rest);
    send_rounds(start + 16'd6, 5);
    wait_swap_done();
    finish_run();
    r_swaps.push_back(start + 16'd6);
    check_banks(1, start, r_swaps);
    expect_activity(11 * 8, 11);
  endtask

  // RESYNCHRONISATION AFTER A LINK OUTAGE
  task automatic test_resync();
    logic [15:0] start;
    logic [31:0] value;
    tb_frame gap;
    int gaps = 0;

    reset_block();
    start = 16'($urandom);
    bring_up(6, 0, 2000, 16, start, 64'($urandom), 2, 0.0);
    send_rounds(start, 10);
    u_source.wait_idle();
    wait_cycles(200);
    send_rounds(start + 16'd50, 10);
    finish_run();

    foreach (frames[f])
      if (frames[f].kind == ZqFrameGap) begin
        gaps++;
        gap = frames[f];
      end
    if (gaps != 1) fail($sformatf("%0d gap frames, expected 1", gaps));
    else if (gap.round != start + 16'd10 || gap.last != start + 16'd50)
      fail($sformatf("gap frame names %0d to %0d, expected %0d to %0d", gap.round, gap.last,
                     start + 10, start + 50));
    for (int r = 0; r < 10; r++)
      if (frame_of(start + 16'(r)) == null) fail($sformatf("no frame for round %0d", start + r));
    for (int r = 51; r < 60; r++)
      if (frame_of(start + 16'(r)) == null) fail($sformatf("no frame for round %0d", start + r));
    expect_all_erased(start + 16'd51, "first frame after a gap frame");
    reg_read(ZqRegCounterBase + 4 * ZqCntResync, value);
    if (value != 1) fail($sformatf("CNT_RESYNC %0d", value));
    reg_read(ZqRegCounterBase + 4 * ZqCntSkippedRounds, value);
    if (value != 41) fail($sformatf("CNT_SKIPPED_ROUNDS %0d, expected 41", value));
    reg_read(ZqRegCounterBase + 4 * ZqCntOutOfRange, value);
    if (value != 2) fail($sformatf("CNT_OUT_OF_RANGE %0d, expected 2", value));
    reg_read(ZqRegCounterBase + 4 * ZqCntLate, value);
    if (value != 4) fail($sformatf("CNT_LATE %0d, expected 4", value));
    expect_activity(120, 19);
  endtask

  // SWAP-LATE OUT_OF_RANGE RECORD
  // Round S is left open and a swap requested, so R_swap is S + 1 and the
  // round condition waits. A pair of far entries for round S + 100 then moves
  // the window base to S + 101 in cycle e + 4, which makes the condition hold
  // there (X = e + 4). The entry accepted in cycle e + 1 takes its bank in X.
  // Its round S + 32800 is below R_swap and 32,699 rounds past the new base,
  // so it is swap-late and OUT_OF_RANGE. With second_pair, the next entry names
  // the same round, finds the swap complete and completes a second
  // resynchronisation with it.
  task automatic swap_late_far_trial(input bit second_pair, input logic [15:0] start);
    logic [63:0] burst[$];
    logic [15:0] far_round, late_round, r_swap, resume;
    logic [1:0] resp;
    logic [31:0] value;
    longint unsigned count, accepted;
    int old_bank, new_bank, found;

    set_static(2000, 16, start);
    restart_enable();
    fb_log.delete();
    keep_fb_log = 1;
    u_source.gap_percent = 0;
    far_round = start + 16'd100;
    late_round = start + 16'd32800;

    // round S open, then the request
    count = u_source.accepted;
    u_source.push(shot_point(check_channel[0], start, 1'b0));
    wait_accepted(count + 1, accepted);
    wait_cycles(20);
    load_generated(64'($urandom), 2, 0.0);
    old_bank = swap_bank;
    request_swap(resp, r_swap);
    new_bank = swap_bank;
    if (resp != ZqRespOkay) fail("swap refused");
    if (r_swap != start + 16'd1) fail($sformatf("R_SWAP %0d, expected %0d", r_swap, start + 1));
    read_status(value);
    if (!value[2]) fail("swap complete before the resynchronisation");

    // the far pair, the swap-late entry and, with second_pair, its partner
    burst.push_back(shot_point(check_channel[0], far_round, 1'b0));
    burst.push_back(shot_point(check_channel[1], far_round, 1'b0));
    burst.push_back(shot_point(check_channel[2], late_round, 1'b0));
    if (second_pair) burst.push_back(shot_point(check_channel[3], late_round, 1'b0));
    count = u_source.accepted;
    foreach (burst[k]) u_source.push(burst[k]);
    wait_accepted(count + longint'(burst.size()), accepted);
    wait_cycles(60);
    wait_swap_done();

    // records of the burst
    found = 0;
    foreach (fb_log[n]) begin
      if (fb_log[n].record.status != ZqStOutOfRange) continue;
      found++;
      if (found > 1 && fb_log[n].accepted != fb_log[n-1].accepted + 1)
        fail($sformatf("burst entry %0d accepted in cycle %0d, not on the next clock", found,
                       fb_log[n].accepted));
      if (found == 3) begin
        if (fb_log[n].record.round != late_round || !fb_log[n].record.erasure ||
            int'(fb_log[n].record.bank) != old_bank)
          fail($sformatf({"entry after the pair: round %0d erasure %0d bank %0d, expected ",
                          "round %0d swap-late on bank %0d"}, fb_log[n].record.round,
                         fb_log[n].record.erasure, fb_log[n].record.bank, late_round, old_bank));
      end else if (fb_log[n].record.erasure || int'(fb_log[n].record.bank) != new_bank) begin
        fail($sformatf("OUT_OF_RANGE entry %0d of the burst: erasure %0d bank %0d, expected %0d",
                       found, fb_log[n].record.erasure, fb_log[n].record.bank, new_bank));
      end
    end
    if (found != burst.size())
      fail($sformatf("%0d OUT_OF_RANGE records, the burst sent %0d", found, burst.size()));

    // the rounds after the new window base
    resume = second_pair ? late_round + 16'd1 : far_round + 16'd1;
    reg_expect(ZqRegWindow, 32'(resume), 32'hffff);
    send_rounds(resume, 4);
    drain();
    for (int r = 0; r < 4; r++)
      if (frame_of(resume + 16'(r)) == null) fail($sformatf("no frame for round %0d", resume + r));
    keep_fb_log = 0;
  endtask

  task automatic test_swap_late_far();
    logic [15:0] start;
    logic [31:0] value;

    reset_block();
    start = 16'($urandom);
    bring_up(4, 0, 2000, 16, start, 64'($urandom), 2, 0.0);
    drain();
    swap_late_far_trial(1'b1, start);
    reg_read(ZqRegCounterBase + 4 * ZqCntResync, value);
    if (value != 2) fail($sformatf("CNT_RESYNC %0d after the first trial, expected 2", value));
    start = 16'($urandom);
    swap_late_far_trial(1'b0, start);
    reg_read(ZqRegCounterBase + 4 * ZqCntResync, value);
    if (value != 3) fail($sformatf("CNT_RESYNC %0d after the second trial, expected 3", value));
    reg_read(ZqRegCounterBase + 4 * ZqCntOutOfRange, value);
    if (value != 7) fail($sformatf("CNT_OUT_OF_RANGE %0d, expected 7", value));
    finish_run();
    if (swap_tally != 3) fail($sformatf("%0d swaps", swap_tally));
    expect_activity(2 + 7 + 8 * 4, 8);
  endtask

  // LONG GAP BEHIND A STALLED DECODER
  // The output FIFO fills and a few rounds wait, so the gap frame cannot leave before the sink
  // opens and every skipped range of the outages merges into it. Two outages make a range
  // that serial arithmetic cannot read, four make one whose count saturates.
  task automatic test_long_gap();
    int outages[2] = '{2, 4};
    int jump = 20000;
    int fill;
    logic [15:0] start;
    logic [15:0] base;
    logic [15:0] round;
    logic [63:0] points[$];
    logic [31:0] value;
    int rounds;
    int gaps;
    tb_frame gap;

    foreach (outages[o]) begin
      reset_block();
      start = 16'($urandom);
      bring_up(4, 0, 4000, 16, start, 64'($urandom), 2, 0.0);
      u_source.gap_percent = 0;
      u_sink.set_mode(SinkNever);
      fill = ZqCfgIq.out_fifo_depth / ((check_count + 5) / 4) + 4;
      send_rounds(start, fill);
      u_source.wait_idle();
      wait_cycles(300);

      // each outage ends with two entries for one round jump - 1 ahead of the window base
      base = start + 16'(fill);
      for (int k = 0; k < outages[o]; k++) begin
        round = base + 16'(jump - 1);
        points.push_back(shot_point(check_channel[0], round, 1'b0));
        points.push_back(shot_point(check_channel[1], round, 1'b0));
        push_points(points);
        u_source.wait_idle();
        wait_cycles(50);
        base = round + 16'd1;
      end
      send_rounds(base, 3);
      u_source.wait_idle();
      wait_cycles(300);

      // the sink opens
      u_sink.set_mode(SinkAlways);
      finish_run();

      rounds = outages[o] * jump;
      gaps = 0;
      foreach (frames[f])
        if (frames[f].kind == ZqFrameGap) begin
          gaps++;
          gap = frames[f];
        end
      if (gaps != 1) begin
        fail($sformatf("%0d outages: %0d gap frames, expected 1", outages[o], gaps));
      end else begin
        if (gap.round != start + 16'(fill) || gap.last != base - 16'd1)
          fail($sformatf("gap frame names %0d to %0d, expected %0d to %0d", gap.round, gap.last,
                         start + 16'(fill), base - 16'd1));
        if (gap.rounds != (rounds < 65535 ? rounds : 65535))
          fail($sformatf("gap frame counts %0d rounds, expected %0d of %0d", gap.rounds,
                         rounds < 65535 ? rounds : 65535, rounds));
      end
      expect_all_erased(base, "first frame after a gap frame");
      for (int r = 0; r < fill; r++)
        if (frame_of(start + 16'(r)) == null) fail($sformatf("no frame for round %0d", start + r));

      reg_read(ZqRegCounterBase + 4 * ZqCntSkippedRounds, value);
      if (value != 32'(rounds))
        fail($sformatf("CNT_SKIPPED_ROUNDS %0d, expected %0d", value, rounds));
      reg_read(ZqRegCounterBase + 4 * ZqCntDroppedRounds, value);
      if (value != 0) fail($sformatf("CNT_DROPPED_ROUNDS %0d, expected 0", value));
      reg_read(ZqRegCounterBase + 4 * ZqCntGapFrames, value);
      if (value != 1) fail($sformatf("CNT_GAP_FRAMES %0d, expected 1", value));
      reg_read(ZqRegCounterBase + 4 * ZqCntResync, value);
      if (value != 32'(outages[o]))
        fail($sformatf("CNT_RESYNC %0d, expected %0d", value, outages[o]));
      expect_activity(4 * (fill + 3), fill + 3);
    end
  endtask
