  // POINT GENERATION
  function automatic logic [63:0] shot_point(input int channel, input logic [15:0] round,
                                             input bit final_round);
    int i, q, prepared;
    if (zqm_gen_shot(channel, i, q, prepared) != 0) begin
      i = $urandom_range(65535, 0) - 32768;
      q = $urandom_range(65535, 0) - 32768;
      prepared = 3;
    end
    if ($urandom_range(3, 0) == 0) prepared = 3;
    return make_point(channel, round, final_round, i, q, prepared);
  endfunction

  // Every expected channel of a round once, in random order.
  function automatic void round_points(input logic [15:0] round, input bit final_round,
                                       ref logic [63:0] points[$]);
    logic [63:0] batch[$];
    for (int i = 0; i < check_count; i++)
      batch.push_back(shot_point(check_channel[i], round, final_round));
    if (final_round)
      for (int d = 0; d < data_count; d++)
        batch.push_back(shot_point(data_channel[d], round, final_round));
    batch.shuffle();
    foreach (batch[k]) points.push_back(batch[k]);
  endfunction

  // Keeps the source queue short so that stimulus follows the block.
  task automatic push_points(ref logic [63:0] points[$], input int unsigned backlog = 256);
    foreach (points[k]) begin
      while (u_source.todo.size() >= backlog) @(posedge clk);
      u_source.push(points[k]);
    end
    points.delete();
  endtask

  task automatic send_rounds(input logic [15:0] first, input int count,
                             input int final_every = 0);
    logic [63:0] points[$];
    for (int k = 0; k < count; k++) begin
      round_points(first + 16'(k), final_every != 0 && (k % final_every) == final_every - 1,
                   points);
      push_points(points);
    end
  endtask

  function automatic longint unsigned plusarg_or(input string name, input longint unsigned value);
    longint unsigned given;
    if ($value$plusargs({name, "=%d"}, given)) return given;
    return value;
  endfunction

  // SMOKE
  task automatic test_smoke();
    logic [15:0] start;
    reset_block();
    start = 16'($urandom_range(1000, 0));
    bring_up(8, 2, 4096, 16, start, 64'($urandom), 0, 0.0);
    u_source.gap_percent = 20;
    send_rounds(start, 40, 10);
    finish_run();
    expect_activity(40 * 8, 40);
    if (gap_frame_tally != 0) fail("gap frame in the smoke test");
  endtask

  // RANDOM TRAFFIC WITH ERRORS
  // Rates are in parts per thousand of points.
  task automatic set_random_sink();
    case ($urandom_range(3, 0))
      0: u_sink.set_mode(SinkAlways);
      1: begin
        u_sink.ready_percent = $urandom_range(90, 20);
        u_sink.set_mode(SinkRandom);
      end
      2: begin
        u_sink.max_on = $urandom_range(64, 4);
        u_sink.max_off = $urandom_range(300, 4);
        u_sink.set_mode(SinkBursts);
      end
      default: begin
        u_sink.stall_cycles = $urandom_range(3000, 500);
        u_sink.set_mode(SinkStall);
      end
    endcase
  endtask

  // SWAP REQUESTS
  import "DPI-C" function int zqm_swap_pending();

  bit both_banks_loaded = 0;
  logic [15:0] last_r_swap;
  int unsigned swap_bursts = 0;
  int unsigned held_swaps = 0;
  int unsigned held_swaps_pending = 0;
  int unsigned swap_status_reads = 0;

  task automatic load_shadow(output bit loaded);
    logic [31:0] status;
    read_status(status);
    loaded = !status[2];
    if (loaded) load_generated(64'($urandom), 0, 0.0);
  endtask

  task automatic swap_after_load(output bit taken, output logic [15:0] r_swap);
    logic [1:0] resp;
    request_swap(resp, r_swap);
    taken = resp == ZqRespOkay;
    if (!taken) fail("swap refused with none pending");
    else last_r_swap = r_swap;
    both_banks_loaded = 1;
  endtask

  // Points on disabled channels for rounds below R_swap, which the rule puts
  // on the old bank. Most name the rounds just below it, the others rounds
  // far behind the window.
  function automatic logic [63:0] unmapped_below(input logic [15:0] r_swap);
    logic [15:0] round;
    int channel;
    channel = unmapped_channel();
    if ($urandom_range(3, 0) != 0) round = r_swap - 16'($urandom_range(40, 1));
    else round = r_swap - 16'($urandom_range(32767, 41));
    return make_point(channel, round, 1'($urandom), $urandom_range(65535, 0) - 32768,
                      $urandom_range(65535, 0) - 32768, $urandom_range(3, 0));
  endfunction

  task automatic random_swap();
    logic [15:0] r_swap;
    bit loaded, taken;
    load_shadow(loaded);
    if (!loaded) return;
    swap_after_load(taken, r_swap);

    // UNMAPPED burst behind the traffic
    if (taken && unmapped_channel() >= 0 && $urandom_range(1, 0) == 0) begin
      repeat ($urandom_range(cfg_timeout, 50)) u_source.push(unmapped_below(r_swap));
      swap_bursts++;
    end
    if ($urandom_range(1, 0) == 0) second_swap();
  endtask

  // SWAP BESIDE A STREAM OF UNMAPPED POINTS
  // Some checks of a round are held back, so the round is still open at the
  // swap request. Points on disabled channels for rounds below R_swap then
  // follow for longer than the round's timeout, with a few LATE points first,
  // and the held checks come in the stream or never. STATUS is read at random
  // times until the swap shows complete.
  task automatic swap_beside_unmapped(input logic [15:0] round);
    logic [63:0] points[$];
    logic [63:0] held[$];
    logic [63:0] stream[$];
    logic [15:0] r_swap;
    logic [31:0] status;
    int unsigned gap_percent;
    int length, place, late_span;
    bit loaded, taken;

    if (unmapped_channel() < 0) return;
    load_shadow(loaded);
    if (!loaded) return;

    // round with held checks
    round_points(round, 1'b0, points);
    if (points.size() > 1)
      repeat ($urandom_range(points.size() > 3 ? 3 : points.size() - 1, 1))
        held.push_back(points.pop_back());
    push_points(points);
    u_source.wait_idle();
    swap_after_load(taken, r_swap);
    if (!taken) return;

    length = int'(cfg_timeout) + 400;
    late_span = $urandom_range(100, 0);
    for (int k = 0; k < length; k++) begin
      if (k < late_span && $urandom_range(9, 0) == 0)
        stream.push_back(shot_point(check_channel[$urandom_range(check_count - 1, 0)],
                                    r_swap - 16'($urandom_range(40, 2)), 1'b0));
      else stream.push_back(unmapped_below(r_swap));
    end
    if ($urandom_range(1, 0) == 0) begin
      place = $urandom_range(length / 2, 0);
      foreach (held[j]) stream.insert(place, held[j]);
    end

    // The stream has no gaps, so that records which wrongly hold the swap
    // would hold it for the whole stream.
    gap_percent = u_source.gap_percent;
    u_source.gap_percent = 0;
    foreach (stream[k]) u_source.push(stream[k]);
    do begin
      wait_cycles($urandom_range(120, 1));
      read_status(status);
      swap_status_reads++;
    end while (status[2] && u_source.busy());
    if (status[2]) held_swaps_pending++;
    else u_source.flush();
    u_source.wait_idle();
    u_source.gap_percent = gap_percent;
    held_swaps++;
  endtask

  // A request with no look at SWAP_PENDING. The response tells whether the
  // earlier swap had completed, and the model learns the outcome, so later
  // banks stay exact. The model completes a swap only once the block must
  // have, so a refusal after that is a fault. Points keep coming through the
  // request, and the model holds those accepted before it to the earlier one.
  int unsigned second_swaps_refused = 0;
  int unsigned second_swaps_taken = 0;

  task automatic second_swap();
    logic [1:0] resp;
    logic [15:0] r_swap;
    logic [31:0] data;
    bit model_pending;

    model_pending = zqm_swap_pending() != 0;
    request_swap(resp, r_swap);
    if (resp == ZqRespSlverr) begin
      second_swaps_refused++;
      if (!model_pending) fail("swap request refused after the earlier swap must have completed");
      reg_read(ZqRegRSwap, data);
      if (data[15:0] != last_r_swap)
        fail($sformatf("R_SWAP %0d after a refused request, the last accepted gave %0d",
                       data[15:0], last_r_swap));
    end else if (resp == ZqRespOkay) begin
      second_swaps_taken++;
      last_r_swap = r_swap;
    end
  endtask

  // COUNTER CLEAR IN MID-TRAFFIC
  // The clear takes effect in cycle A + 5 of its write's acceptance A, and a
  // read accepted in cycle R counts exactly the events with A + 5 <= e + D <= R
  // (see tb_counter_timing.svh). The counters are read at the next quiet
  // point and checked against the model's events, the statuses and leaks also
  // against the feedback records, then cleared again so the end of the run
  // checks them exactly. Counters read in mid-traffic are checked there too.
  bit clear_open = 0;
  int unsigned clears_mid = 0;
  int unsigned quiet_checks = 0;
  int unsigned mid_reads = 0;

  task automatic clear_mid_traffic();
    logic [1:0] resp;
    u_axil.write(ZqRegCtrl, {29'd0, 1'b1, 1'b0, 1'b1}, resp);
    if (resp != ZqRespOkay) fail($sformatf("CTRL clear answered %0d", resp));
    note_clear();
    clear_open = 1;
    clears_mid++;
  endtask

  // A few counters read while points stream.
  task automatic read_counters_mid();
    logic [31:0] value;
    repeat ($urandom_range(4, 1)) begin
      read_counter_timed($urandom_range(StatsFirstCounter - 1, 0), value);
      mid_reads++;
    end
  endtask

  // The statuses and leaks of the feedback records that a read accepted in
  // cycle read_at after the clear accepted in cycle since counts, from their
  // acceptance cycles (D of 4 and 23).
  function automatic longint records_counted(input int index, input longint unsigned read_at,
                                             input longint since);
    longint n = 0;
    longint from;
    int delay;
    bit hit;
    delay = (index == ZqCntLeak) ? 23 : 4;
    from = (since < 0) ? 0 : since + 5;
    foreach (fb_log[k]) begin
      hit = (index == ZqCntLeak) ? fb_log[k].record.leak :
            fb_log[k].record.status != ZqStNormal && int'(fb_log[k].record.status) - 1 == index;
      if (hit && longint'(fb_log[k].accepted) + delay >= from &&
          fb_log[k].accepted + 64'(delay) <= read_at)
        n++;
    end
    return n;
  endfunction

  // Everything has timed out and the output is empty. One unmapped point
  // lets the model see the time, so it closes expired rounds and completes
  // a swap before the counters are taken.
  task automatic quiet_counter_check();
    logic [31:0] value[ZqCounters];
    logic [31:0] status;
    longint unsigned read_at[ZqCounters];
    longint lo, hi, records;
    int channel;

    wait_output_empty();
    channel = unmapped_channel();
    if (channel >= 0) begin
      u_source.push(make_point(channel, 16'($urandom), 1'b0, 0, 0));
      u_source.wait_idle();
    end
    while (u_source.acc_data.size() != 0) @(posedge clk);
    read_status(status);
    if (status[2]) fail("swap pending at a quiet point");
    if (zqm_swap_pending() != 0) fail("the model holds a swap pending at a quiet point");
    for (int i = 0; i < ZqCounters; i++) begin
      read_counter_timed(i, value[i]);
      read_at[i] = u_axil.read_accept_cycle;
    end

    if (clear_open) begin
      // the feedback records give the statuses and leaks independently of the model
      for (int i = 0; i < ZqCounters; i++) begin
        if (i > ZqCntExtra && i != ZqCntLeak) continue;
        records = records_counted(i, read_at[i], clear_at);
        if (longint'(value[i]) != records)
          fail($sformatf("counter %s is %0d after the clear in cycle %0d, the records give %0d",
                         counter_name(i), value[i], clear_at, records));
      end
      counter_window(ZqCntFrames, read_at[ZqCntFrames], clear_at, lo, hi);
      $display("[%0d] clear in cycle %0d: frames %0d (%0d to %0d), late %0d", cycle, clear_at,
               value[ZqCntFrames], lo, hi, value[ZqCntLate]);
      quiet_checks++;
    end
    check_counter_reads();

    clear_counters();
    fb_log.delete();
    clear_open = 0;
    set_random_sink();
  endtask

  task automatic test_random();
    int rounds;
    int checks, data;
    logic [15:0] round;
    logic [63:0] points[$];
    logic [63:0] batch[$];
    logic [63:0] copy;
    int unsigned drop_rate, dup_rate, unmapped_rate, extra_rate, late_rate, oor_rate;
    logic [15:0] unmapped_round;
    logic [31:0] status;
    logic [31:0] word;
    int channel;
    int clear_round;
    int stream_at;
    bit final_round;

    rounds = int'(plusarg_or("rounds", 400));
    checks = $urandom_range(40, 1);
    data = $urandom_range(8, 0);
    drop_rate = $urandom_range(30, 3);
    dup_rate = $urandom_range(30, 3);
    unmapped_rate = $urandom_range(30, 3);
    extra_rate = $urandom_range(30, 3);
    late_rate = $urandom_range(15, 3);
    oor_rate = $urandom_range(10, 2);
    reset_block();
    round = 16'($urandom);
    $display("random: %0d rounds, %0d checks, %0d data, first round %0d", rounds, checks, data,
             round);

    // disabled map words with their other fields set
    repeat ($urandom_range(4, 0)) begin
      word = map_entry(1'($urandom), $urandom_range(255, 0), $urandom_range(255, 0));
      word[31] = 1'b0;
      write_map($urandom_range(Channels - 1, 0), word);
    end

    bring_up(checks, data, $urandom_range(3000, 300), $urandom_range(16, 1), round,
             64'($urandom), 0, 0.0);
    last_r_swap = round;
    u_source.gap_percent = $urandom_range(60, 0);
    u_source.max_gap = $urandom_range(6, 1);
    u_axil.max_delay = $urandom_range(4, 0);
    keep_fb_log = 1;
    clear_round = $urandom_range(rounds - 1, rounds / 4);
    stream_at = $urandom_range(rounds / 2, 0);
    both_banks_loaded = 0;

    for (int k = 0; k < rounds; k++) begin
      if (k % 50 == 0) set_random_sink();
      final_round = $urandom_range(99, 0) < 8;
      batch.delete();
      round_points(round, final_round, batch);

      foreach (batch[j]) begin
        if ($urandom_range(999, 0) < oor_rate) begin
          // an out-of-range point is always followed by a mapped one
          points.push_back(shot_point(check_channel[$urandom_range(check_count - 1, 0)],
                                      round + 16'($urandom_range(800, 40)), final_round));
        end
        if ($urandom_range(999, 0) < unmapped_rate) begin
          channel = unmapped_channel();
          case ($urandom_range(3, 0))
            0: unmapped_round = round - 16'($urandom_range(40, 1));
            1: unmapped_round = last_r_swap - 16'($urandom_range(8, 1));
            default: unmapped_round = round;
          endcase
          if (channel >= 0) points.push_back(shot_point(channel, unmapped_round, final_round));
        end
        if ($urandom_range(999, 0) < late_rate)
          points.push_back(shot_point(check_channel[$urandom_range(check_count - 1, 0)],
                                      round - 16'($urandom_range(40, 1)), 1'b0));
        if (!final_round && data != 0 && $urandom_range(999, 0) < extra_rate)
          points.push_back(shot_point(data_channel[$urandom_range(data - 1, 0)], round, 1'b0));
        if ($urandom_range(999, 0) >= drop_rate) points.push_back(batch[j]);
        if ($urandom_range(999, 0) < dup_rate) begin
          copy = batch[j];
          copy[15:0] = 16'($urandom);
          points.push_back(copy);
        end
      end

      // sometimes the next round overlaps this one
      if ($urandom_range(99, 0) < 20) begin
        round_points(round + 16'd1, 1'b0, points);
        points.shuffle();
        k++;
        round++;
      end
      push_points(points);
      round++;

      // counters cleared and read while points stream
      if (k == clear_round || $urandom_range(99, 0) < 2) clear_mid_traffic();
      if ($urandom_range(99, 0) < 4) read_counters_mid();

      // a link outage long enough for a resynchronisation
      if ($urandom_range(199, 0) == 0) round += 16'($urandom_range(60, 33));

      // a pause long enough for every open round to time out
      if ($urandom_range(99, 0) < 2) begin
        u_source.wait_idle();
        wait_cycles(cfg_timeout + 200);
        if (clear_open) quiet_counter_check();
      end
      if ($urandom_range(99, 0) < 2) random_swap();
      else if (both_banks_loaded && $urandom_range(99, 0) < 2) second_swap();
      else if ($urandom_range(99, 0) < 2 || (k >= stream_at && held_swaps == 0)) begin
        swap_beside_unmapped(round);
        k++;
        round++;
      end

      // STATUS at random times while the model holds a swap pending
      if (zqm_swap_pending() != 0 && $urandom_range(3, 0) == 0) begin
        read_status(status);
        swap_status_reads++;
      end
    end
    if (clear_open) begin
      u_source.wait_idle();
      wait_cycles(cfg_timeout + 200);
      quiet_counter_check();
    end
    finish_run();
    check_counter_reads();
    $display("random: %0d clears in mid-traffic, %0d checked at quiet points", clears_mid,
             quiet_checks);
    $display("random: %0d counter reads in mid-traffic, %0d counter reads checked", mid_reads,
             counter_reads_checked);
    $display("random: second swap requests %0d refused, %0d taken", second_swaps_refused,
             second_swaps_taken);
    $display("%s", $sformatf({"random: %0d UNMAPPED bursts behind swaps, %0d swaps beside an ",
                              "UNMAPPED stream (%0d pending at its end), %0d STATUS reads"},
                             swap_bursts, held_swaps, held_swaps_pending, swap_status_reads));
    expect_activity(longint'(rounds) * longint'(checks) / 2, rounds / 4);
    if (quiet_checks == 0) fail("no counter clear in mid-traffic was checked");
    if (mid_reads == 0) fail("no counter read in mid-traffic");
    if (held_swaps == 0) fail("no swap beside a stream of UNMAPPED points");
  endtask

  // ACCURACY
  // Conditions spread from 1 to 100 over the channels; a tenth of the points
  // are far from every state.
  task automatic test_accuracy(input int nstates);
    int unsigned words[12];
    int shots, checks, rounds, misses;
    int i, q;
    logic [15:0] round;
    logic [63:0] points[$];
    logic [63:0] batch[$];
    longint unsigned seed;
    string path;
    real cond;

    shots = int'(plusarg_or("shots", 100000));
    checks = 64;
    rounds = (shots + checks - 1) / checks;
    seed = 64'($urandom);
    if (!$value$plusargs("dump=%s", path)) path = $sformatf("llr_dump_%s.txt", test_name);
    reset_block();
    round = 16'($urandom);
    plan_map(checks, 0);
    set_static(1 << 20, 16, round);
    for (int k = 0; k < checks; k++) begin
      cond = 1.0 + 99.0 * real'(k) / real'(checks - 1);
      if (zqm_gen_channel(seed, check_channel[k], nstates, cond, words) != 0)
        fail($sformatf("generator refused channel %0d", check_channel[k]));
      load_params(check_channel[k], words);
    end
    swap_now();
    restart_enable();

    if (zqm_dump_open(path) != 0) fail($sformatf("cannot open %s", path));
    dump_on = 1;
    accuracy_on = 1;
    zqm_accuracy_reset();
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkAlways);
    for (int r = 0; r < rounds; r++) begin
      batch.delete();
      for (int k = 0; k < checks; k++) begin
        if ($urandom_range(9, 0) == 0 && zqm_gen_wide_point(check_channel[k], i, q) == 0)
          batch.push_back(make_point(check_channel[k], round, 1'b0, i, q, 3));
        else batch.push_back(shot_point(check_channel[k], round, 1'b0));
      end
      batch.shuffle();
      foreach (batch[k]) points.push_back(batch[k]);
      push_points(points);
      round++;
    end
    finish_run();
    accuracy_on = 0;
    dump_on = 0;
    zqm_dump_close();
    misses = zqm_accuracy_summary();
    if (misses != 0) fail($sformatf("%0d LLRs outside the error budget", misses));
    expect_activity(longint'(rounds) * longint'(checks), rounds);
  endtask

  // BACKPRESSURE WITH EACH DEPTH
  task automatic test_backpressure_depth();
    int depths[3] = '{1, 4, 16};
    logic [15:0] start;
    foreach (depths[d]) begin
      reset_block();
      start = 16'($urandom);
      bring_up($urandom_range(16, 6), 2, 2000, depths[d], start, 64'($urandom), 2, 0.0);
      u_source.gap_percent = 0;
      u_sink.max_on = 200;
      u_sink.max_off = 2500;
      u_sink.set_mode(SinkBursts);
      send_rounds(start, 700, 25);
      finish_run();
      $display("depth %0d: %0d frames, %0d gap frames naming %0d rounds", depths[d], frame_tally,
               gap_frame_tally, gap_round_tally);
      expect_activity(700, 100);
      if (gap_round_tally == 0) fail($sformatf("no round dropped with DEPTH %0d", depths[d]));
    end
  endtask

  // FEW CHECKS AT ONE POINT PER CLOCK
  task automatic test_few_checks();
    int depths[2] = '{1, 16};
    logic [15:0] start;
    foreach (depths[d]) begin
      for (int checks = 1; checks <= 3; checks++) begin
        reset_block();
        start = 16'($urandom);
        bring_up(checks, 0, 1000, depths[d], start, 64'($urandom), 0, 0.0);
        u_source.gap_percent = 0;
        u_sink.set_mode(SinkAlways);
        send_rounds(start, 1500);
        finish_run();
        expect_activity(1500 * checks, 1500);
        if (gap_frame_tally != 0)
          fail($sformatf("%0d gap frames with %0d checks and DEPTH %0d", gap_frame_tally, checks,
                         depths[d]));
      end
    end
  endtask

  // LAGGING CHANNEL AND INTERLEAVED ROUNDS
  // Apart from the first frame after a restart, no detector may be erased.
  task automatic check_no_erasure(input int skip_first);
    foreach (frames[f]) begin
      if (f < skip_first || frames[f].kind == ZqFrameGap) continue;
      foreach (frames[f].entries[e])
        if (frames[f].entries[e][8])
          fail($sformatf("frame %0d entry %0d erased", frames[f].round, e));
    end
  endtask

  task automatic test_lagging_channel();
    logic [15:0] start;
    logic [63:0] points[$];
    int lagging;
    int rounds = 200;
    int channels[$];
    logic [31:0] value;

    // one check 15 rounds behind the others
    reset_block();
    start = 16'($urandom);
    bring_up(12, 0, 50000, 16, start, 64'($urandom), 2, 0.0);
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkAlways);
    lagging = $urandom_range(check_count - 1, 0);
    for (int r = 0; r < rounds + 15; r++) begin
      logic [63:0] batch[$];
      if (r < rounds)
        for (int i = 0; i < check_count; i++)
          if (i != lagging) batch.push_back(shot_point(check_channel[i], start + 16'(r), 1'b0));
      if (r >= 15) batch.push_back(shot_point(check_channel[lagging], start + 16'(r - 15), 1'b0));
      batch.shuffle();
      foreach (batch[k]) points.push_back(batch[k]);
      push_points(points);
    end
    finish_run();
    expect_activity(rounds * check_count, rounds);
    if (gap_frame_tally != 0) fail("gap frame with a lagging channel");
    reg_read(ZqRegCounterBase + 4 * ZqCntTimeout, value);
    if (value != 0) fail($sformatf("%0d timeout erasures with a lagging channel", value));
    check_no_erasure(1);

    // sixteen rounds at a time, channel by channel
    reset_block();
    start = 16'($urandom);
    bring_up(10, 0, 50000, 16, start, 64'($urandom), 2, 0.0);
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkAlways);
    for (int block = 0; block < 12; block++) begin
      channels.delete();
      for (int i = 0; i < check_count; i++) channels.push_back(check_channel[i]);
      channels.shuffle();
      foreach (channels[c])
        for (int r = 0; r < 16; r++)
          points.push_back(shot_point(channels[c], start + 16'(16 * block + r), 1'b0));
      push_points(points);
    end
    finish_run();
    expect_activity(12 * 16 * check_count, 12 * 16);
    if (gap_frame_tally != 0) fail("gap frame with interleaved rounds");
    reg_read(ZqRegCounterBase + 4 * ZqCntTimeout, value);
    if (value != 0) fail($sformatf("%0d timeout erasures with interleaved rounds", value));
    check_no_erasure(1);
  endtask

  // DISPATCH
  task automatic run_test(input string name);
    case (name)
      "smoke": test_smoke();
      "random": test_random();
      "random_init": test_random();
      "accuracy2": test_accuracy(2);
      "accuracy3": test_accuracy(3);
      "ties": test_ties();
      "boxplus_erasure": test_boxplus_erasure();
      "backpressure_depth": test_backpressure_depth();
      "lagging_channel": test_lagging_channel();
      "few_checks": test_few_checks();
      "swap_after_run": test_swap_after_run();
      "swap_race": test_swap_race();
      "swap_mid_round": test_swap_mid_round();
      "resync": test_resync();
      "swap_late_far": test_swap_late_far();
      "long_gap": test_long_gap();
      "data_in_regular": test_data_in_regular();
      "shadow_read_pending": test_shadow_read_pending();
      "restart_prev": test_restart_prev();
      "final_frames": test_final_frames();
      "reset_mid_traffic": test_reset_mid_traffic();
      "registers": test_registers();
      "timeout_entry": test_timeout_entry();
      "swap_unmapped": test_swap_unmapped();
      "swap_late_flood": test_swap_late_flood();
      "bursty_depth": test_bursty_depth();
      "counter_timing": test_counter_timing();
      "handover_edge": test_handover_edge();
      "queue_full": test_queue_full();
      "wide_resync": test_wide_resync();
      "disable_stream": test_disable_stream();
      "drain_status": test_drain_status();
      "restart_oor": test_restart_oor();
      "restart_output": test_restart_output();
      "swap_effect": test_swap_effect();
      "counter_statuses": test_counter_statuses();
      "stat_skipped_timing": test_stat_skipped_timing();
      "resync_span": test_resync_span();
      "resync_span_random": test_resync_span_random();
      "resync_wrap": test_resync_wrap();
      "resync_wrap_random": test_resync_wrap_random();
      default: run_stats_test(name);
    endcase
  endtask
