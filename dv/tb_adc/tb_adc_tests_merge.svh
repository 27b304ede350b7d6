  // LANE MERGE UNDER AN OVERRUN FLOOD
  // Every feedline runs zero-gap windows of 240 samples with full tone masks,
  // all ending in one cycle, and feedline 0 takes a full-mask trigger in every
  // cycle in which a window runs and its next one is not due, which is
  // OVERRUN. Feedlines 1 to 3 pause for two windows after every few rounds.
  // At each pause no window entry is granted, feedline 0's OVERRUN records
  // enter lane 0 in almost every cycle, and the merge serves lane 0 one cycle
  // in four while the other lanes' last bursts drain. Windows that never pause
  // load lane 0 this way only at a rare alignment of their bursts.
  localparam int FloodHoldOff = 16;  // cycles before a window of feedline 0 with no fill offered
  localparam int FloodPause = 2;  // windows of feedline 0 between two groups
  localparam int FloodAhead = 8;  // rounds beyond the running window that fill triggers may name
  localparam int FloodTail = 200;  // cycles of flood after the last window of feedline 1

  int flood_group;  // rounds per group
  int flood_last;  // rounds from ROUND_START to flood_last - 1 are sent
  bit flood_fill_frames;  // feedline 0's windows are LATE and its OVERRUN triggers fill the frames
  bit flood_stop;
  longint unsigned flood_stopped;  // cycle of the stop
  int flood_newest;  // newest round queued on feedline 1
  int flood_fresh;  // next round that no taken fill trigger has named
  int flood_strays[Feedlines];

  // A round behind every round the test sends, so LATE as long as the window
  // base stays within half the round range of ROUND_START.
  function automatic int flood_late_round();
    return int'(cur.round_start) - 1;
  endfunction

  // Round of window k of a feedline. Feedline 0's windows in the pauses
  // and after the last group carry a LATE round.
  function automatic int flood_window_round(input int f, input int k);
    int round;
    if (f != 0) return int'(cur.round_start) + k;
    if (flood_fill_frames || k % (flood_group + FloodPause) >= flood_group)
      return flood_late_round();
    round = int'(cur.round_start) + flood_group * (k / (flood_group + FloodPause)) +
        k % (flood_group + FloodPause);
    return round < flood_last ? round : flood_late_round();
  endfunction

  // Windows of every feedline, each queued once the one before is accepted.
  // Feedlines 1 to 3 add an OVERRUN trigger of a LATE or a far round inside
  // some windows that do not end a group.
  task automatic flood_windows(input int stray_percent);
    longint unsigned end_cycle, s, at, stray_at;
    longint unsigned first_start[Feedlines];
    int next[Feedlines];
    int left, round;
    end_cycle = cycle + LeadCycles + 8 + longint'(window_len(0) / 4);
    for (int f = 0; f < Feedlines; f++) begin
      next[f] = 0;
      first_start[f] = 4 * end_cycle + 4 - longint'(window_len(f));
    end
    left = Feedlines;
    while (left > 0) begin
      for (int f = 0; f < Feedlines; f++) begin
        if (next[f] < 0 || trig_queue[f].size() != 0) continue;
        if (f == 0 ? flood_stop : int'(cur.round_start) + next[f] >= flood_last) begin
          next[f] = -1;
          left--;
          continue;
        end
        round = flood_window_round(f, next[f]);
        if (next[f] == 0) s = first_start[f];
        else if (f != 0 && next[f] % flood_group == 0)
          s = env_end[f] + FloodPause * longint'(window_len(f));
        else s = env_end[f];
        at = (s - longint'(cur.align[f])) / 4;
        if (at < cycle + LeadCycles)
          env_fail($sformatf("test: window of feedline %0d at sample %0d can no longer be placed",
                             f, s));

        // a stray OVERRUN trigger inside the running window
        if (f != 0 && next[f] % flood_group != 0 && at > cycle + LeadCycles + 16 &&
            $urandom_range(99, 0) < stray_percent) begin
          stray_at = $urandom_range(int'(at - 8), int'(cycle + LeadCycles));
          env_trigger(f, $urandom_range(3, 0), 8'hff,
                      $urandom_range(1, 0) ? flood_late_round() : round + 40, 1'b0,
                      $urandom_range(3, 0), stray_at);
          flood_strays[f]++;
        end

        env_trigger(f, int'((s - longint'(cur.align[f])) % 4), 8'hff, round, 1'b0,
                    $urandom_range(3, 0), at);
        if (f == 1) flood_newest = round;
        next[f]++;
      end
      @(posedge clk);
    end
  endtask

  // Feedline 0's fill trigger, offered while a window of feedline 0 runs
  // and held back for a few cycles before the next one, so that the window
  // finds room in the expander. For the frames, a fill trigger names the next
  // round that none has named, up to the round of the running window of the
  // other feedlines and, while that window ends a group, up to FloodAhead
  // rounds beyond it. The records of the triggers taken in a pause then fill
  // frame positions.
  task automatic flood_fill();
    int seen, limit, running;
    seen = env_trig_log.size();
    running = int'(cur.round_start);
    fill_trig[0] = '0;
    fill_trig[0].tone_mask = 8'hff;
    while (!flood_stop) begin
      for (; seen < env_trig_log.size(); seen++) begin
        if (env_trig_log[seen].f == 0 && env_trig_log[seen].overrun &&
            int'(env_trig_log[seen].trig.round) == flood_fresh)
          flood_fresh++;
        if (env_trig_log[seen].f == 1 && !env_trig_log[seen].overrun)
          running = int'(env_trig_log[seen].trig.round);
      end
      limit = running;
      if ((running - int'(cur.round_start) + 1) % flood_group == 0) limit += FloodAhead;
      if (limit > flood_last - 1) limit = flood_last - 1;
      fill_on[0] = 4 * (cycle + 2) + 3 + longint'(cur.align[0]) < env_end[0] &&
          (trig_queue[0].size() == 0 || trig_queue[0][0].at > cycle + FloodHoldOff);
      fill_trig[0].lane = 2'($urandom_range(3, 0));
      fill_trig[0].prepared = 2'($urandom_range(3, 0));
      fill_trig[0].round = 16'(!flood_fill_frames ? flood_late_round() :
                               flood_fresh < limit ? flood_fresh : limit);
      @(posedge clk);
    end
    fill_on[0] = 0;
  endtask

  task automatic merge_flood_body();
    /* verilator no_inline_task */
    int rounds, window_triggers, overruns;
    longint unsigned first;
    rounds = plusarg_or("rounds", 12);
    flood_group = plusarg_or("group", 4);
    flood_last = int'(cur.round_start) + rounds;
    flood_newest = int'(cur.round_start);
    flood_fresh = int'(cur.round_start);
    flood_stop = 0;
    foreach (flood_strays[f]) flood_strays[f] = 0;

    // an unfiltered capture of the first 1,024 records in the merge
    env_capture_arm(1'b0, 0);
    first = cycle;
    fork
      flood_fill();
      begin
        wait (flood_newest == flood_last - 1);
        env_wait_accepted(1);
        wait_cycles(FloodTail);
        wait (!flood_fill_frames || flood_fresh == flood_last);
        flood_stopped = cycle;
        flood_stop = 1;
      end
    join_none
    flood_windows(plusarg_or("stray_percent", 25));
    env_wait_accepted(-1);
    wait_cycles(2);
    drain_all(20_000);

    // every round once, in order
    expect_round_order(cur.round_start, 16'(flood_last));
    expect_equal("frames", longint'(env_frames), rounds);
    expect_equal("gap frames", longint'(env_gap_frames), 0);
    window_triggers = 0;
    overruns = 0;
    foreach (env_trig_log[k]) begin
      if (!env_trig_log[k].overrun) window_triggers++;
      else if (env_trig_log[k].f == 0) overruns++;
    end
    expect_at_least("window triggers", window_triggers, Feedlines * rounds);
    expect_at_least("OVERRUN triggers of feedline 0", overruns,
                    longint'(flood_stopped - first) / 40);
    $display("flood: cycles %0d to %0d, %0d OVERRUN triggers on feedline 0, %0d stray triggers, %0d OVERRUN records",
             first, flood_stopped, overruns, flood_strays[1] + flood_strays[2] + flood_strays[3],
             env_status_count[ZqStOverrun]);

    // moments of the whole run and the captured records
    env_stats_compare(1'b0);
    env_capture_wait_full(20_000);
    env_capture_read_all();
  endtask

  task automatic test_adc_merge_flood(input bit fill_frames);
    zq_adc_setup_t setup;
    setup = env_default_setup();
    for (int c = 28; c < Channels; c++) setup.map[c] = '0;
    for (int f = 0; f < Feedlines; f++) set_window(setup, f, 4, 60, 31);
    setup.timeout = 24'hffffff;
    setup.depth = 16;
    begin_run(setup);
    flood_fill_frames = fill_frames;
    merge_flood_body();
  endtask
