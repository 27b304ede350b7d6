  // RESYNCHRONISATIONS THAT BRING A ROUND NUMBER BACK
  // A window of 4,800 samples on the test feedline carries round a with some
  // of its tones, so a stays open while OVERRUN triggers inside that window
  // form far pairs whose skips add up to 2^16 rounds or a multiple of it. The
  // new round a then takes the round slot of the abandoned one and differs
  // from it only in its generation. The abandoned window's records reach the
  // assembler after the last skip report, and the new round is sent so that
  // they come before its handover, after its handover and ahead of its own
  // records, or after its frame. Every abandoned record must be discarded
  // and counted once, and the new round's frame must hold its own records.
  typedef enum int {
    WrapAfterGap,  // a window 800 samples after the abandoned one
    WrapZeroGap,  // a window at zero gap after it
    WrapOverrun  // an OVERRUN trigger inside it
  } wrap_new_e;

  typedef enum int {
    WrapComplete,
    WrapOld,
    WrapChain,
    WrapBetween,
    WrapNew,
    WrapAfter
  } wrap_role_e;

  typedef struct {
    int f;
    longint unsigned s;
    int round;
    int mask;
    bit overrun;
    wrap_role_e role;
  } wrap_trig_t;

  localparam int WrapSettle = 50;  // cycles from a far pair's acceptance to its counter read
  localparam int WrapLateGap = 800;  // samples between the abandoned window and the new one
  localparam int WrapMergeWait = 4 * ZqMergeDepth;  // a record leaves the merge within this

  localparam int WrapTrials = 7;

  // the trial under way
  string wrap_name;
  bit wrap_running;  // every feedline's tones are checks and every feedline sends each round
  wrap_new_e wrap_mode;
  int wrap_between;  // rounds between pairs: 0 none, 1 the others' windows, 2 an OVERRUN trigger
  int wrap_test_f;
  int wrap_skips[$];
  wrap_trig_t wrap_trigs[$];
  zq_counter_e wrap_zero_counters[6] = '{ZqCntDuplicate, ZqCntLate, ZqCntOutOfRange, ZqCntExtra,
                                         ZqCntTimeout, ZqCntDroppedRounds};

  // SKIP SIZES
  // Each skip lies between 34 and 32,768 rounds, so both triggers of a pair
  // are far whether the first names the pair's round or the one before.
  function automatic void wrap_split(input longint total, input int parts);
    longint left, lo, hi, size;
    left = total;
    wrap_skips.delete();
    for (int k = 0; k < parts; k++) begin
      lo = left - 32768 * longint'(parts - k - 1);
      hi = left - 34 * longint'(parts - k - 1);
      if (lo < 34) lo = 34;
      if (hi > 32768) hi = 32768;
      size = lo + longint'($urandom_range(int'(hi - lo), 0));
      wrap_skips.push_back(int'(size));
      left -= size;
    end
  endfunction

  // PLACEMENT
  task automatic wrap_place(input int f, input longint unsigned s, input int mask, input int round,
                            input int prepared, input wrap_role_e role, input bit overrun = 1'b0);
    /* verilator no_inline_task */
    wrap_trig_t trig;
    longint unsigned placed;
    place(f, s, mask, round, 1'b0, prepared, placed);
    trig.f = f;
    trig.s = placed;
    trig.round = round;
    trig.mask = mask;
    trig.overrun = overrun;
    trig.role = role;
    wrap_trigs.push_back(trig);
  endtask

  // One round on the feedlines of the mask, the test feedline with a mask
  // of its own and the others starting at most 64 cycles ahead of it.
  task automatic wrap_round(input int round, input int feedlines, input int test_f,
                            input int test_mask, input int prepared, input int gap,
                            input wrap_role_e role);
    /* verilator no_inline_task */
    longint unsigned start, s;
    start = plan_end[test_f] + longint'(gap);
    wrap_place(test_f, start, test_mask, round, prepared, role);
    for (int f = 0; f < Feedlines; f++) begin
      if (f == test_f || !feedlines[f]) continue;
      s = plan_end[f] + longint'(gap);
      if (s + 256 < start) s = start - 256 + s % 4;
      wrap_place(f, s, tone_mask(f, 1'b0), round, $urandom_range(3, 0), role);
    end
  endtask

  // An OVERRUN trigger inside the running window of feedline f, as early as
  // the driver can reach.
  task automatic wrap_overrun(input int f, input int mask, input int round, input int prepared,
                              input wrap_role_e role);
    /* verilator no_inline_task */
    longint unsigned s;
    s = 4 * (cycle + LeadCycles) + longint'(cur.align[f]);
    if (4 * (plan_last[f] + 1) + longint'(cur.align[f]) > s)
      s = 4 * (plan_last[f] + 1) + longint'(cur.align[f]);
    s += longint'($urandom_range(3, 0));
    if (s >= plan_end[f])
      env_fail($sformatf("test: OVERRUN trigger of round %0d planned at sample %0d, the window ends at %0d",
                         wrap_number(round), s, plan_end[f]));
    wrap_place(f, s, mask, round, prepared, role, 1'b1);
  endtask

  // LOOK-UPS
  function automatic bit wrap_trig_of(input env_fb_entry_t entry, output wrap_trig_t trig);
    foreach (wrap_trigs[k])
      if (wrap_trigs[k].f == entry.f && wrap_trigs[k].s == entry.rec.timestamp) begin
        trig = wrap_trigs[k];
        return 1'b1;
      end
    return 1'b0;
  endfunction

  function automatic longint unsigned wrap_accepted(input wrap_trig_t trig);
    foreach (env_trig_log[k])
      if (env_trig_log[k].f == trig.f && env_trig_log[k].s == trig.s) return env_trig_log[k].cycle;
    env_fail($sformatf("test: no trigger of feedline %0d at sample %0d accepted", trig.f, trig.s));
    return 0;
  endfunction

  function automatic int wrap_number(input int round);
    return round & 32'hffff;
  endfunction

  function automatic int wrap_position(input logic [7:0] channel);
    zq_map_entry_t entry;
    entry = cur.map[channel];
    return int'(entry.index);
  endfunction

  function automatic int wrap_measurement(input zq_feedback_t rec);
    return zqm_measurement_entry(int'(rec.llr), int'(rec.erasure || rec.leak), int'(rec.leak));
  endfunction

  function automatic logic [15:0] wrap_detector(input int cur_entry, input int prev_entry);
    return 16'(zqm_detector_entry(int'($signed(cur_entry[7:0])), cur_entry[8], cur_entry[9],
                                  int'($signed(prev_entry[7:0])), prev_entry[8]));
  endfunction

  // TRIALS
  function automatic void wrap_choose(input int trial, output zq_adc_setup_t setup);
    int decim;
    case (trial)
      // the ranges of the IQ build's failing input
      0: begin
        wrap_skips = {21846, 21846, 21844};
        wrap_name = "three ranges, one feedline";
        wrap_running = 1'b0;
        wrap_mode = WrapAfterGap;
        wrap_between = 0;
      end
      1: begin
        wrap_split(65536, 3);
        wrap_name = "three ranges, rounds between";
        wrap_running = 1'b1;
        wrap_mode = WrapAfterGap;
        wrap_between = 1;
      end
      2: begin
        wrap_skips = {32768, 32768};
        wrap_name = "two ranges of 32768";
        wrap_running = 1'b0;
        wrap_mode = WrapAfterGap;
        wrap_between = 2;
      end
      // round a is also the round between the second and third pairs
      3: begin
        wrap_skips = {32768, 32768, 32768, 32768};
        wrap_name = "131072 rounds";
        wrap_running = 1'b1;
        wrap_mode = WrapAfterGap;
        wrap_between = 1;
      end
      4: begin
        wrap_split(65536, 3);
        wrap_name = "handed over first, one feedline";
        wrap_running = 1'b0;
        wrap_mode = WrapZeroGap;
        wrap_between = 0;
      end
      5: begin
        wrap_split(65536, 4);
        wrap_name = "handed over first, all feedlines";
        wrap_running = 1'b1;
        wrap_mode = WrapZeroGap;
        wrap_between = 2;
      end
      default: begin
        wrap_split(65536, 3);
        wrap_name = "frame first";
        wrap_running = 1'b1;
        wrap_mode = WrapOverrun;
        wrap_between = 0;
      end
    endcase

    wrap_test_f = $urandom_range(Feedlines - 1, 0);
    setup = env_default_setup();
    if (wrap_running) all_checks(setup);
    else checks_on(setup, wrap_test_f);
    for (int f = 0; f < Feedlines; f++) set_window(setup, f, 4, 60 + 8 * f, $urandom_range(31, 0));
    decim = 4 << $urandom_range(3, 0);
    set_window(setup, wrap_test_f, decim, 4800 / decim, $urandom_range(31, 0));
    setup.timeout = timeout_for(setup, 400);
    setup.round_start = 16'($urandom);

    // The generator's traces follow the bank loaded last, so with both banks
    // alike the prepared state sets the sign of most LLRs, and the abandoned
    // window (state 0) and the new one (state 1) give different detectors.
    setup.same_banks = 1'b1;
  endfunction

  // One trial from the block's reset and set-up.
  task automatic wrap_trial();
    /* verilator no_inline_task */
    wrap_trig_t trig;
    zq_feedback_t rec;
    logic [31:0] value;
    string name, skips, feedline_use;
    bit running, more;
    int test_f, between, feedlines, full, old_mask, between_mask, a, h, y1, y2, index, matched;
    int abandoned, overruns, gaps, differ, checked, position;
    longint total, sum;
    longint unsigned chain_done, old_first, old_last, new_accept, others_accept, new_frame;
    int first_skipped[$], last_skipped[$];
    int meas_new[Channels], meas_next[Channels];
    bit has_new[Channels], has_next[Channels];
    int stale_meas[$], stale_position[$];
    logic [15:0] want;
    wrap_new_e mode;

    name = wrap_name;
    running = wrap_running;
    mode = wrap_mode;
    between = wrap_between;
    test_f = wrap_test_f;
    env_set_tready(SinkAlways);
    wrap_trigs.delete();
    feedlines = running ? 4'hf : 1 << test_f;
    full = tone_mask(test_f, 1'b0);
    a = int'(cur.round_start) + 3;
    skips = "";
    foreach (wrap_skips[k]) skips = {skips, $sformatf(" %0d", wrap_skips[k])};
    feedline_use = running ? "all feedlines" : "one feedline";
    $display("test: %s: feedline %0d, D %0d, B %0d, %s, round %0d, skips%s", name, test_f,
             cur.decim[test_f], cur.boxcars[test_f], feedline_use, wrap_number(a), skips);

    // ROUNDS BEFORE THE CHAIN
    for (int r = 0; r < 3; r++)
      wrap_round(a - 3 + r, feedlines, test_f, full, $urandom_range(3, 0), $urandom_range(16, 0),
                 WrapComplete);
    old_mask = full;
    repeat ($urandom_range(3, 1)) old_mask &= ~(1 << $urandom_range(Tones - 1, 0));
    wrap_round(a, feedlines, test_f, old_mask, 0, $urandom_range(16, 0), WrapOld);
    abandoned = popcount(old_mask) + (running ? Channels - Tones : 0);
    env_wait_accepted(-1);

    // CHAIN OF FAR PAIRS
    // Each pair is read back from the counters before the next trigger is
    // placed, so every later trigger is judged against the new window base.
    h = a;
    total = 0;
    foreach (wrap_skips[k]) begin
      y2 = h + wrap_skips[k] - 1;
      y1 = $urandom_range(1, 0) ? y2 - 1 : y2;
      first_skipped.push_back(h);
      last_skipped.push_back(y2);
      wrap_overrun(test_f, $urandom_range(255, 1), y1, $urandom_range(3, 0), WrapChain);
      wrap_overrun(test_f, $urandom_range(255, 1), y2, $urandom_range(3, 0), WrapChain);
      env_wait_accepted(test_f);
      wait_cycles(WrapSettle);
      total += wrap_skips[k];
      counter_value(ZqCntResync, value);
      expect_equal($sformatf("%s: CNT_RESYNC after far pair %0d", name, k), longint'(value), k + 1);
      counter_value(ZqCntSkippedRounds, value);
      expect_equal($sformatf("%s: CNT_SKIPPED_ROUNDS after far pair %0d", name, k),
                   longint'(value), total);
      h = y2 + 1;

      // a round of the new window, abandoned by the next pair
      if (between == 0 || k + 1 == wrap_skips.size()) continue;
      if (between == 1) begin
        for (int f = 0; f < Feedlines; f++)
          if (f != test_f && feedlines[f])
            wrap_place(f, plan_end[f] + longint'($urandom_range(16, 0)), tone_mask(f, 1'b0), h,
                       $urandom_range(3, 0), WrapBetween);
        abandoned += Channels - Tones;
      end else begin
        between_mask = full & ~(1 << $urandom_range(Tones - 1, 0));
        wrap_overrun(test_f, between_mask, h, $urandom_range(3, 0), WrapBetween);
        abandoned += popcount(between_mask);
      end
      env_wait_accepted(-1);
      wait_cycles(WrapSettle);
    end
    chain_done = cycle;
    if (16'(h) != 16'(a))
      env_fail($sformatf("test: %s: the skips end at round %0d", name, wrap_number(h)));

    // THE NEW ROUND AND TWO MORE
    case (mode)
      WrapAfterGap: wrap_round(a, feedlines, test_f, full, 1, WrapLateGap, WrapNew);
      WrapZeroGap: wrap_round(a, feedlines, test_f, full, 1, 0, WrapNew);
      default: begin
        wrap_overrun(test_f, full, a, 1, WrapNew);
        for (int f = 0; f < Feedlines; f++)
          if (f != test_f && feedlines[f])
            wrap_place(f, plan_end[f], tone_mask(f, 1'b0), a, $urandom_range(3, 0), WrapNew);
      end
    endcase
    for (int r = 1; r < 3; r++)
      wrap_round(a + r, feedlines, test_f, full, $urandom_range(3, 0), $urandom_range(16, 0),
                 WrapAfter);
    drain_all();
    expect_placed();
    expect_equal($sformatf("%s: feedback records", name), longint'(all_records()),
                 longint'(planned_records));

    // STATUSES
    // The far pairs' entries are OUT_OF_RANGE by the rules. Every entry of an
    // OVERRUN trigger is shown as OVERRUN and every window record is NORMAL.
    overruns = 0;
    foreach (wrap_trigs[k]) if (wrap_trigs[k].overrun) overruns += popcount(wrap_trigs[k].mask);
    foreach (env_fb_log[k]) begin
      if (!wrap_trig_of(env_fb_log[k], trig)) begin
        env_fail($sformatf("test: %s: record of channel %0d round %0d (sample %0d) from no planned trigger",
                           name, env_fb_log[k].rec.channel, env_fb_log[k].rec.round,
                           env_fb_log[k].rec.timestamp));
        continue;
      end
      if (env_fb_log[k].rec.status != (trig.overrun ? ZqStOverrun : ZqStNormal) ||
          env_fb_log[k].rec.round != 16'(trig.round))
        env_fail($sformatf("test: %s: record of channel %0d round %0d has status %0d, expected %0d",
                           name, env_fb_log[k].rec.channel, env_fb_log[k].rec.round,
                           env_fb_log[k].rec.status, trig.overrun ? ZqStOverrun : ZqStNormal));
    end

    // ORDER OF ARRIVAL
    // A record reaches the assembler in the cycle it leaves the merge, at
    // most WrapMergeWait cycles after its feedback cycle, and the new round
    // is handed over no earlier than seven cycles after its trigger.
    old_first = '1;
    old_last = 0;
    new_accept = 0;
    others_accept = 0;
    foreach (env_fb_log[k]) begin
      if (!wrap_trig_of(env_fb_log[k], trig) || trig.role != WrapOld || trig.f != test_f) continue;
      if (env_fb_log[k].cycle < old_first) old_first = env_fb_log[k].cycle;
      if (env_fb_log[k].cycle > old_last) old_last = env_fb_log[k].cycle;
    end
    foreach (wrap_trigs[k]) begin
      if (wrap_trigs[k].role != WrapNew) continue;
      if (wrap_trigs[k].f == test_f) new_accept = wrap_accepted(wrap_trigs[k]);
      else if (wrap_accepted(wrap_trigs[k]) > others_accept)
        others_accept = wrap_accepted(wrap_trigs[k]);
    end
    if (old_first <= chain_done)
      env_fail($sformatf("test: %s: abandoned record on fb_o[%0d] in cycle %0d, before the chain ended in cycle %0d",
                         name, test_f, old_first, chain_done));
    case (mode)
      WrapAfterGap:
        if (old_last + WrapMergeWait >= new_accept + 7)
          env_fail($sformatf("test: %s: abandoned record in cycle %0d may reach the assembler after the new round's trigger of cycle %0d is handed over",
                             name, old_last, new_accept));
      // The new trigger's eight entries are granted in the eight cycles from
      // its acceptance plus 2, so the round is handed over within 14 cycles
      // of it once the other feedlines' entries are in.
      WrapZeroGap:
        if (old_first <= new_accept + 14 || (running && others_accept + 40 > new_accept))
          env_fail($sformatf("test: %s: abandoned record in cycle %0d, new round's triggers in cycles %0d and %0d",
                             name, old_first, others_accept, new_accept));
      default: ;
    endcase

    // GAP FRAMES
    // Gap frames follow round a - 1 and name the skipped ranges in order, a
    // frame taking one range or several merged, with its count saturated.
    expect_round_order(16'(a - 3), 16'(a + 3));
    index = 3;
    gaps = 0;
    while (index < env_frame_log.size() && env_frame_log[index].kind == ZqFrameGap) begin
      more = index + 1 < env_frame_log.size() && env_frame_log[index + 1].kind == ZqFrameGap;
      matched = -1;
      sum = 0;
      if (gaps < first_skipped.size() && env_frame_log[index].round == 16'(first_skipped[gaps]))
        for (int j = gaps; j < wrap_skips.size() && matched < 0; j++) begin
          sum += wrap_skips[j];
          if (env_frame_log[index].last == 16'(last_skipped[j]) &&
              env_frame_log[index].rounds == (sum > 65535 ? 65535 : sum) &&
              (more || j + 1 == wrap_skips.size()))
            matched = j;
        end
      if (matched < 0) begin
        env_fail($sformatf("test: %s: gap frame %0d to %0d of %0d rounds is not the skipped ranges from round %0d",
                           name, env_frame_log[index].round, env_frame_log[index].last,
                           env_frame_log[index].rounds,
                           wrap_number(gaps < first_skipped.size() ? first_skipped[gaps] : a)));
        break;
      end
      gaps = matched + 1;
      index++;
    end
    expect_equal($sformatf("%s: skipped ranges in gap frames", name), gaps, wrap_skips.size());
    gaps = index - 3;

    // THE NEW ROUND'S FRAME
    // After the gap frames every detector of round a is erased, with the
    // leak flag of its own record. Round a + 1 then takes its detectors from
    // the new records, which the abandoned records of round a would change.
    foreach (has_new[p]) begin
      has_new[p] = 0;
      has_next[p] = 0;
    end
    foreach (env_fb_log[k]) begin
      if (!wrap_trig_of(env_fb_log[k], trig)) continue;
      rec = env_fb_log[k].rec;
      position = wrap_position(rec.channel);
      if (trig.role == WrapNew) begin
        meas_new[position] = wrap_measurement(rec);
        has_new[position] = 1'b1;
      end else if (trig.role == WrapAfter && rec.round == 16'(a + 1)) begin
        meas_next[position] = wrap_measurement(rec);
        has_next[position] = 1'b1;
      end else if ((trig.role == WrapOld || trig.role == WrapBetween) && rec.round == 16'(a)) begin
        stale_meas.push_back(wrap_measurement(rec));
        stale_position.push_back(position);
      end
    end
    if (index + 1 >= env_frame_log.size() || env_frame_log[index].round != 16'(a) ||
        env_frame_log[index].kind != ZqFrameDetector ||
        env_frame_log[index].count != check_count()) begin
      env_fail($sformatf("test: %s: no detector frame of round %0d after the gap frames", name,
                         wrap_number(a)));
    end else begin
      new_frame = env_frame_log[index].cycle;
      for (int p = 0; p < check_count(); p++) begin
        if (!has_new[p] || !has_next[p]) begin
          env_fail($sformatf("test: %s: position %0d has no record of round %0d or %0d", name, p,
                             wrap_number(a), wrap_number(a + 1)));
          continue;
        end
        want = wrap_detector(meas_new[p], 16'h100);
        if (env_frame_log[index].entries[p] != want)
          env_fail($sformatf("test: %s: round %0d entry %0d is 0x%04h, expected 0x%04h", name,
                             wrap_number(a), p, env_frame_log[index].entries[p], want));
        want = wrap_detector(meas_next[p], meas_new[p]);
        if (env_frame_log[index+1].entries[p] != want)
          env_fail($sformatf("test: %s: round %0d entry %0d is 0x%04h, expected 0x%04h", name,
                             wrap_number(a + 1), p, env_frame_log[index+1].entries[p], want));
      end
      differ = 0;
      checked = 0;
      foreach (stale_meas[k]) begin
        position = stale_position[k];
        if (position >= check_count() || !has_next[position]) continue;
        checked++;
        if (wrap_detector(meas_next[position], stale_meas[k]) !=
            wrap_detector(meas_next[position], meas_new[position]))
          differ++;
      end
      $display("test: %s: %0d of %0d abandoned records of round %0d would change the frame of round %0d",
               name, differ, checked, wrap_number(a), wrap_number(a + 1));
      expect_at_least($sformatf("%s: abandoned records that would change a detector", name),
                      differ, 1);
      if (mode == WrapOverrun && new_frame >= old_first)
        env_fail($sformatf("test: %s: frame of round %0d in cycle %0d, after the abandoned record of cycle %0d",
                           name, wrap_number(a), new_frame, old_first));
    end

    // COUNTERS
    counter_value(ZqCntResync, value);
    expect_equal($sformatf("%s: CNT_RESYNC", name), longint'(value), wrap_skips.size());
    counter_value(ZqCntSkippedRounds, value);
    expect_equal($sformatf("%s: CNT_SKIPPED_ROUNDS", name), longint'(value), total);
    counter_value(ZqCntDiscarded, value);
    expect_equal($sformatf("%s: CNT_DISCARDED", name), longint'(value), abandoned);
    counter_value(ZqCntOverrun, value);
    expect_equal($sformatf("%s: CNT_OVERRUN", name), longint'(value), overruns);
    counter_value(ZqCntGapFrames, value);
    expect_equal($sformatf("%s: CNT_GAP_FRAMES", name), longint'(value), gaps);
    counter_value(ZqCntFrames, value);
    expect_equal($sformatf("%s: CNT_FRAMES", name), longint'(value), 6);
    foreach (wrap_zero_counters[k]) begin
      counter_value(wrap_zero_counters[k], value);
      expect_equal($sformatf("%s: CNT_%s", name, counter_name(int'(wrap_zero_counters[k]))),
                   longint'(value), 0);
    end
    env_check_run();
    $display("test: %s: %0d rounds skipped in %0d ranges, %0d gap frames, %0d records discarded",
             name, total, wrap_skips.size(), gaps, abandoned);
  endtask

  task automatic test_adc_resync_wrap();
    zq_adc_setup_t setup;
    for (int trial = 0; trial < WrapTrials; trial++) begin
      wrap_choose(trial, setup);
      begin_run(setup);
      wrap_trial();
    end
  endtask
