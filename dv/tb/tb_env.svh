  // The window only accepts accesses with no swap pending, so the shadow
  // bank is the other one of the bank the last accepted request activates.
  int swap_bank = 0;

  // GAP TALLIES
  // A gap frame whose count saturated names fewer rounds than the counters hold.
  longint unsigned gap_saturated_tally = 0;

  function automatic void tally_gap(input int rounds);
    gap_frame_tally++;
    gap_round_tally += rounds;
    if (rounds >= 65535) gap_saturated_tally++;
  endfunction

  // REGISTER ACCESS
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [1:0] expected = ZqRespOkay);
    /* verilator no_inline_task */
    u_axil.write_expect(addr, data, expected);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          input logic [1:0] expected = ZqRespOkay);
    /* verilator no_inline_task */
    u_axil.read_expect(addr, data, expected);
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    /* verilator no_inline_task */
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) != (expected & mask))
      fail($sformatf("register 0x%04h reads 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data,
                     expected, mask));
  endtask

  import "DPI-C" function int zqm_swap_status(input longint unsigned issue_cycle,
                                              input int pending,
                                              input longint unsigned seen_cycle);

  // The model checks a pending swap against its deadline once it has the
  // records of every point accepted up to the read.
  task automatic read_status(output logic [31:0] status);
    /* verilator no_inline_task */
    longint unsigned issued;
    longint unsigned seen;
    issued = cycle;
    reg_read(ZqRegStatus, status);
    seen = (u_source.acc_cycle.size() != 0) ? u_source.acc_cycle[0] : cycle;
    if (zqm_swap_status(issued, int'(status[2]), (seen != 0) ? seen - 1 : 0) != 0)
      $display("[%0d] model: %s", cycle, zqm_last_error());
  endtask

  // RESET
  function automatic void clear_state();
    u_source.acc_data.delete();
    u_source.acc_cycle.delete();
    frame_beat = 0;
    frames.delete();
    next_round = '0;
    erase_prev();
    round_recs.delete();
    expected_shot = 0;
    far_pending = 0;
    ts_known = 0;
    bank_of_round.delete();
    fb_log.delete();
    for (int c = 0; c < Channels; c++) map_word[c] = '0;
    check_count = 0;
    data_count = 0;
    cfg_timeout = ZqTimeoutReset;
    cfg_depth = 16;
    cfg_round_start = '0;
    swap_bank = 0;
    frames_before_restart = 0;
    clear_tallies();
    reset_counter_timing();
  endfunction

  function automatic void clear_tallies();
    foreach (status_tally[s]) status_tally[s] = 0;
    leak_tally = 0;
    frame_tally = 0;
    gap_frame_tally = 0;
    gap_round_tally = 0;
    gap_saturated_tally = 0;
    refused_min = 0;
    refused_max = 0;
    swap_tally = 0;
  endfunction

  // The reset is asserted at once, possibly in mid-cycle, and released at a
  // falling edge.
  task automatic reset_block(input int unsigned cycles = 8);
    rst_n = 1'b0;
    may_accept = 0;
    must_accept = 0;
    repeat (cycles) @(posedge clk);
    clear_state();
    zqm_reset();
    zqm_set_static(cfg_timeout, cfg_depth, 32'(cfg_round_start));
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_cycles(input int unsigned cycles);
    /* verilator no_inline_task */
    repeat (cycles) @(posedge clk);
  endtask

  // CHANNEL MAP
  function automatic logic [31:0] map_entry(input bit role, input int index, input int qubit);
    zq_map_entry_t entry;
    entry = '0;
    entry.enable = 1'b1;
    entry.role = zq_role_e'(role);
    entry.index = 8'(index);
    entry.qubit = 8'(qubit);
    return entry;
  endfunction

  function automatic void update_counts();
    int unsigned counts = zqm_map_counts();
    zq_map_entry_t entry;
    check_count = int'(counts[8:0]);
    data_count = int'(counts[24:16]);
    for (int c = 0; c < Channels; c++) begin
      entry = map_word[c];
      if (entry.enable && entry.role == ZqRoleCheck) check_channel[entry.index] = c;
      if (entry.enable && entry.role == ZqRoleData) data_channel[entry.index] = c;
    end
  endfunction

  // The model decides whether the block must accept a map write.
  task automatic write_map(input int channel, input logic [31:0] word);
    /* verilator no_inline_task */
    int refuse;
    refuse = zqm_write_map(channel, word);
    reg_write(ZqRegMapBase + 16'(4 * channel), word, refuse ? ZqRespSlverr : ZqRespOkay);
    if (refuse != 0) refused_max++;
    else map_word[channel] = word;
    update_counts();
  endtask

  // Picks distinct random channels for the checks and data qubits and writes
  // the map in random order. Earlier entries are disabled first.
  task automatic plan_map(input int checks, input int data);
    /* verilator no_inline_task */
    int channels[$];
    int order[$];
    logic [31:0] words[Channels];
    for (int c = 0; c < Channels; c++) begin
      if (map_word[c][31]) write_map(c, '0);
      channels.push_back(c);
      words[c] = '0;
    end
    channels.shuffle();
    for (int i = 0; i < checks; i++) begin
      words[channels[i]] = map_entry(ZqRoleCheck, i, $urandom_range(255, 0));
      order.push_back(channels[i]);
    end
    for (int d = 0; d < data; d++) begin
      words[channels[checks+d]] = map_entry(ZqRoleData, d, $urandom_range(255, 0));
      order.push_back(channels[checks+d]);
    end
    order.shuffle();
    foreach (order[k]) write_map(order[k], words[order[k]]);
    reg_expect(ZqRegMapCounts, zqm_map_counts());
    if (check_count != checks || data_count != data)
      fail($sformatf("map holds %0d checks and %0d data, planned %0d and %0d", check_count,
                     data_count, checks, data));
  endtask

  // A channel that no map entry enables, for UNMAPPED points.
  function automatic int unmapped_channel();
    int c;
    for (int tries = 0; tries < 1000; tries++) begin
      c = $urandom_range(Channels - 1, 0);
      if (!map_word[c][31]) return c;
    end
    return -1;
  endfunction

  // STATIC REGISTERS
  task automatic set_static(input int unsigned timeout, input int unsigned depth,
                            input logic [15:0] round_start);
    /* verilator no_inline_task */
    reg_write(ZqRegTimeout, timeout);
    reg_write(ZqRegDepth, depth);
    reg_write(ZqRegRoundStart, 32'(round_start));
    reg_expect(ZqRegTimeout, timeout);
    reg_expect(ZqRegDepth, depth);
    reg_expect(ZqRegRoundStart, 32'(round_start));
    cfg_timeout = timeout;
    cfg_depth = depth;
    cfg_round_start = round_start;
    zqm_set_static(timeout, depth, 32'(round_start));
  endtask

  // PARAMETERS
  int unsigned chan_words[Channels][12];  // last set written for each channel

  task automatic load_params(input int channel, input int unsigned words[12]);
    /* verilator no_inline_task */
    int shadow;
    shadow = 1 - swap_bank;
    for (int s = 0; s < ZqStates; s++) begin
      for (int w = 0; w < 4; w++) begin
        reg_write(ZqRegParamBase + 16'(64 * channel + 16 * s + 4 * w), words[4*s+w]);
        zqm_write_param_window(shadow, channel, s, w, words[4*s+w]);
      end
    end
    chan_words[channel] = words;
  endtask

  // Generated parameter sets for every mapped channel. nstates 0 mixes 2
  // and 3 states; cond 0 draws condition numbers from 1 to 100.
  task automatic load_generated(input longint unsigned seed, input int nstates, input real cond);
    /* verilator no_inline_task */
    int unsigned words[12];
    int states;
    real c;
    for (int ch = 0; ch < Channels; ch++) begin
      if (!map_word[ch][31]) continue;
      states = (nstates == 0) ? $urandom_range(3, 2) : nstates;
      c = (cond == 0.0) ? 1.0 + 99.0 * real'($urandom_range(1000, 0)) / 1000.0 : cond;
      if (zqm_gen_channel(seed, ch, states, c, words) != 0)
        fail($sformatf("generator refused channel %0d", ch));
      load_params(ch, words);
    end
  endtask

  // Reads back a channel's shadow words and compares them with the model.
  // Only written states can be read, the others are unknown.
  task automatic check_shadow(input int channel, input bit [2:0] states = 3'b111);
    /* verilator no_inline_task */
    logic [31:0] data;
    int shadow;
    shadow = 1 - swap_bank;
    for (int s = 0; s < ZqStates; s++) begin
      if (!states[s]) continue;
      for (int w = 0; w < 4; w++) begin
        reg_read(ZqRegParamBase + 16'(64 * channel + 16 * s + 4 * w), data);
        if (data != zqm_read_param(shadow, channel, s, w))
          fail($sformatf("shadow channel %0d state %0d word %0d reads 0x%08h, model 0x%08h",
                         channel, s, w, data, zqm_read_param(shadow, channel, s, w)));
      end
    end
  endtask

  // SWAP
  // The model learns of the request in the cycle the write is accepted.
  task automatic request_swap(output logic [1:0] resp, output logic [15:0] r_swap);
    /* verilator no_inline_task */
    logic [31:0] data;
    r_swap = 'x;
    fork
      u_axil.write(ZqRegSwap, 32'h1, resp);
      begin
        @(u_axil.write_accepted);
        zqm_swap_write(u_axil.accept_cycle);
      end
    join
    if (resp == ZqRespOkay) begin
      reg_read(ZqRegRSwap, data);
      r_swap = data[15:0];
      if (zqm_swap_requested(32'(r_swap), u_axil.accept_cycle, u_axil.response_cycle) != 0)
        $display("[%0d] model: %s", cycle, zqm_last_error());
      swap_tally++;
      swap_bank = 1 - swap_bank;
    end else if (resp == ZqRespSlverr) begin
      void'(zqm_swap_refused());
      refused_min++;
      refused_max++;
    end else begin
      fail($sformatf("SWAP write answered %0d", resp));
    end
  endtask

  task automatic wait_swap_done(input int unsigned limit = 100000);
    /* verilator no_inline_task */
    logic [31:0] status;
    int unsigned start = 32'(cycle);
    do begin
      read_status(status);
      if (32'(cycle) - start > limit) begin
        fail("swap still pending");
        return;
      end
    end while (status[2]);
    if (status[3] != swap_bank)
      fail($sformatf("bank %0d active after the swap, expected %0d", status[3], swap_bank));
  endtask

  task automatic swap_now(input logic [1:0] expected = ZqRespOkay);
    /* verilator no_inline_task */
    logic [1:0] resp;
    logic [15:0] r_swap;
    request_swap(resp, r_swap);
    if (resp != expected) fail($sformatf("swap answered %0d, expected %0d", resp, expected));
    if (resp == ZqRespOkay) wait_swap_done();
  endtask

  // CONTROL
  // A restart may find frames of the old run still in the output FIFO. A test
  // that makes one sets frames_before_restart to their number, and the frame
  // check takes up the new run once they have left (end_frame).
  task automatic on_restart();
    /* verilator no_inline_task */
    expected_shot = 0;
    far_pending = 0;
    if (frame_beat != 0) fail("restart with a frame partly received");
    if (frames_before_restart > 0) return;
    next_round = cfg_round_start;
    erase_prev();
    round_recs.delete();
    bank_of_round.delete();
  endtask

  // Restart and enable in one write; the model restarts in the cycle the
  // write is accepted.
  task automatic restart_enable(input bit restart = 1);
    /* verilator no_inline_task */
    logic [1:0] resp;
    logic [1:0] expected;
    expected = (zqm_enable_allowed() != 0) ? ZqRespOkay : ZqRespSlverr;
    may_accept = 1;
    fork
      u_axil.write(ZqRegCtrl, {30'd0, restart, 1'b1}, resp);
      begin
        @(u_axil.write_accepted);
        if (restart && expected == ZqRespOkay) begin
          zqm_restart();
          on_restart();
        end
      end
    join
    if (resp != expected) fail($sformatf("CTRL enable answered %0d, expected %0d", resp, expected));
    if (resp != ZqRespOkay) begin
      may_accept = 0;
    end else begin
      wait_cycles(2);
      must_accept = may_accept;
    end
  endtask

  task automatic disable_block();
    /* verilator no_inline_task */
    must_accept = 0;
    reg_write(ZqRegCtrl, 32'h0);
    may_accept = 0;
  endtask

  task automatic clear_counters();
    /* verilator no_inline_task */
    reg_write(ZqRegCtrl, {29'd0, 1'b1, 1'b0, may_accept});
    zqm_clear_counters();
    clear_tallies();
    note_clear();
  endtask

  // Typical bring-up after a reset: map, static registers, parameters into
  // the shadow bank, a swap that completes at once, then restart and enable.
  task automatic bring_up(input int checks, input int data, input int unsigned timeout,
                          input int unsigned depth, input logic [15:0] round_start,
                          input longint unsigned seed, input int nstates = 0,
                          input real cond = 0.0);
    /* verilator no_inline_task */
    reg_expect(ZqRegId, ZqIdValue);
    reg_expect(ZqRegBuild, {16'(Channels), 8'(ZqCfgIq.lanes), 8'(ZqBuildIq)});
    plan_map(checks, data);
    set_static(timeout, depth, round_start);
    load_generated(seed, nstates, cond);
    swap_now();
    restart_enable();
  endtask

  // END OF TEST
  task automatic wait_output_empty();
    /* verilator no_inline_task */
    int quiet = 0;
    u_sink.set_mode(SinkAlways);
    while (quiet < 32) begin
      @(posedge clk);
      quiet = det_req.tvalid ? 0 : quiet + 1;
    end
    if (frame_beat != 0) fail("output idle with a frame partly received");
  endtask

  task automatic wait_drained(input int unsigned limit = 1_000_000);
    /* verilator no_inline_task */
    logic [31:0] status;
    int unsigned start = 32'(cycle);
    do begin
      read_status(status);
      if (32'(cycle) - start > limit) begin
        fail("block not drained");
        break;
      end
    end while (!status[1]);
  endtask

  // Sends what is queued, clears ENABLE, and waits for the drain and for the
  // output FIFO to empty.
  task automatic drain();
    /* verilator no_inline_task */
    u_source.wait_idle();
    disable_block();
    wait_drained(2 * cfg_timeout + 100000);
    wait_output_empty();
    if (u_source.acc_data.size() != 0)
      fail($sformatf("%0d accepted points have no feedback record after the drain",
                     u_source.acc_data.size()));
  endtask

  task automatic check_counters();
    /* verilator no_inline_task */
    logic [31:0] value;
    logic [31:0] counter[ZqCounters];
    longint expected;
    for (int index = 0; index < ZqCounters; index++) begin
      reg_read(ZqRegCounterBase + 16'(4 * index), value);
      counter[index] = value;
      if (index >= StatsFirstCounter) begin
        if (zqs_counter_check(index - StatsFirstCounter, value) != 0)
          fail($sformatf("counter %s is %0d, model %0d to %0d", counter_name(index), value,
                         zqs_counter_lo(index - StatsFirstCounter),
                         zqs_counter_hi(index - StatsFirstCounter)));
      end else if (zqm_counter_check(index, value) != 0)
        fail($sformatf("counter %s is %0d, model expects %0d", counter_name(index), value,
                       zqm_expected_counter(index)));
      case (index)
        ZqCntDuplicate: expected = longint'(status_tally[ZqStDuplicate]);
        ZqCntLate: expected = longint'(status_tally[ZqStLate]);
        ZqCntOutOfRange: expected = longint'(status_tally[ZqStOutOfRange]);
        ZqCntUnmapped: expected = longint'(status_tally[ZqStUnmapped]);
        ZqCntExtra: expected = longint'(status_tally[ZqStExtra]);
        ZqCntOverrun: expected = 0;
        ZqCntLeak: expected = longint'(leak_tally);
        ZqCntFrames: expected = longint'(frame_tally);
        ZqCntGapFrames: expected = longint'(gap_frame_tally);
        ZqCntSwaps: expected = longint'(swap_tally);
        default: expected = -1;
      endcase
      if (expected >= 0 && value != 32'(expected))
        fail($sformatf("counter %s is %0d, the testbench saw %0d", counter_name(index), value,
                       expected));
    end
    if (gap_saturated_tally == 0 ?
        32'(counter[ZqCntDroppedRounds] + counter[ZqCntSkippedRounds]) != 32'(gap_round_tally) :
        longint'(counter[ZqCntDroppedRounds]) + longint'(counter[ZqCntSkippedRounds]) <
        longint'(gap_round_tally))
      fail($sformatf("dropped %0d and skipped %0d rounds, gap frames name %0d",
                     counter[ZqCntDroppedRounds], counter[ZqCntSkippedRounds], gap_round_tally));
    if (counter[ZqCntRefused] < 32'(refused_min) || counter[ZqCntRefused] > 32'(refused_max))
      fail($sformatf("CNT_REFUSED is %0d, the testbench saw %0d to %0d refusals",
                     counter[ZqCntRefused], refused_min, refused_max));
  endtask

  function automatic string counter_name(input int index);
    string names[$] = '{"DUPLICATE", "LATE", "OUT_OF_RANGE", "UNMAPPED", "EXTRA", "OVERRUN",
                        "TIMEOUT", "LEAK", "RESYNC", "SKIPPED_ROUNDS", "FRAMES", "GAP_FRAMES",
                        "DROPPED_ROUNDS", "DISCARDED", "REFUSED", "SWAPS", "STAT_OVERFLOW",
                        "STAT_SKIPPED"};
    return (index < names.size()) ? names[index] : $sformatf("%0d", index);
  endfunction

  // Registers the spec fixes once the block has drained.
  task automatic check_end_state();
    /* verilator no_inline_task */
    logic [31:0] status;
    read_status(status);
    if (!status[1] || status[0])
      fail($sformatf("STATUS 0x%08h after the drain", status));
    if (status[2] || status[3] != swap_bank)
      fail($sformatf("STATUS 0x%08h, expected no swap pending and bank %0d active", status,
                     swap_bank));
    reg_expect(ZqRegWindow, {next_round, next_round});
    reg_expect(ZqRegMapCounts, zqm_map_counts());
    if (fb_latency >= 0) reg_expect(ZqRegFbLatency, 32'(fb_latency), 32'hff);
    check_counters();
  endtask

  // Drain, end-of-test checks and the model's closing check.
  task automatic finish_run();
    /* verilator no_inline_task */
    int model_errors;
    longint depth_emitted, depth_dropped;
    drain();
    check_end_state();
    model_errors = zqm_finish();
    if (model_errors != 0) $display("model: %0d errors, last: %s", model_errors, zqm_last_error());
    report_depth_rule(depth_emitted, depth_dropped);
  endtask

  task automatic expect_activity(input longint unsigned min_records,
                                 input longint unsigned min_frames);
    /* verilator no_inline_task */
    if (fb_records < min_records)
      fail($sformatf("only %0d feedback records, the test needs %0d", fb_records, min_records));
    if (frames.size() < min_frames)
      fail($sformatf("only %0d frames, the test needs %0d", frames.size(), min_frames));
  endtask

  task automatic report();
    /* verilator no_inline_task */
    int total;
    total = int'(errors + u_axil.errors + u_source.errors + u_sink.errors) + zqm_errors();
    $display("test %s: %0d records, %0d frames, %0d gap frames, %0d cycles, %0d errors (model %0d)",
             test_name, fb_records, frame_tally, gap_frame_tally, total_cycles, total,
             zqm_errors());
    $display("feedback latency: %0d cycles on every record", fb_latency);
    $display("statuses: normal %0d duplicate %0d late %0d out of range %0d unmapped %0d extra %0d, leak %0d, gap rounds %0d, swaps %0d",
             status_tally[ZqStNormal],
             status_tally[ZqStDuplicate], status_tally[ZqStLate], status_tally[ZqStOutOfRange],
             status_tally[ZqStUnmapped], status_tally[ZqStExtra], leak_tally, gap_round_tally,
             swap_tally);
    if (total == 0) $display("PASS %s", test_name);
    else $fatal(1, "FAIL %s: %0d errors", test_name, total);
  endtask
