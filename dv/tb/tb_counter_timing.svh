  // COUNTER TIMING
  // specification, Counter clear and Counter timing: a clear whose CTRL write is
  // accepted in cycle A clears every counter in A + 5, and a read accepted in
  // cycle R counts exactly the events with A + 5 <= e + D <= R, e the cycle the
  // event shows at a port and D the counter's delay. The model keeps the event
  // cycles (zqm_counter_events); the testbench keeps A and the refusals, which
  // the model does not follow. Reads are checked once the model knows every
  // event up to them: at a quiet point or at the end of the run.
  typedef struct {
    int index;
    longint unsigned read_at;
    logic [31:0] value;
    longint clear_at;
    longint unsigned refused_lo;
    longint unsigned refused_hi;
  } counter_read_t;

  longint clear_at = -1;  // acceptance of the last clear, -1 for none since reset
  longint unsigned refused_min_at_clear = 0;
  longint unsigned refused_max_at_clear = 0;
  counter_read_t counter_reads[$];
  int unsigned counter_reads_checked = 0;

  function automatic void reset_counter_timing();
    clear_at = -1;
    refused_min_at_clear = 0;
    refused_max_at_clear = 0;
    counter_reads.delete();
  endfunction

  // A clear accepted: address and data share a cycle.
  function automatic void note_clear();
    if (u_axil.aw_accept_cycle != u_axil.w_accept_cycle)
      fail($sformatf("clear: address accepted in cycle %0d, data in %0d", u_axil.aw_accept_cycle,
                     u_axil.w_accept_cycle));
    clear_at = longint'(u_axil.accept_cycle);
    refused_min_at_clear = refused_min;
    refused_max_at_clear = refused_max;
  endfunction

  // One counter read, kept with its acceptance cycle for a later check.
  task automatic read_counter_timed(input int index, output logic [31:0] value);
    /* verilator no_inline_task */
    reg_read(ZqRegCounterBase + 16'(4 * index), value);
    counter_reads.push_back('{index: index, read_at: u_axil.read_accept_cycle, value: value,
                              clear_at: clear_at,
                              refused_lo: refused_min - refused_min_at_clear,
                              refused_hi: refused_max - refused_max_at_clear});
  endtask

  // Events of a counter that a read accepted in cycle read_at after the clear
  // at clear_at counts, surely (lo) and possibly (hi).
  // The statistics counters come from the statistics model, which knows their
  // events only as of now, so they are read at quiet points only.
  function automatic void counter_window(input int index, input longint unsigned read_at,
                                         input longint clear_at, output longint lo,
                                         output longint hi);
    if (index >= StatsFirstCounter) begin
      lo = zqs_counter_lo(index - StatsFirstCounter);
      hi = zqs_counter_hi(index - StatsFirstCounter);
    end else begin
      lo = zqm_counter_events(index, (clear_at < 0) ? 0 : longint'(clear_at) + 5, read_at, hi);
    end
  endfunction

  function automatic void check_counter_reads();
    longint lo, hi;
    foreach (counter_reads[k]) begin
      if (counter_reads[k].index == ZqCntRefused) begin
        lo = longint'(counter_reads[k].refused_lo);
        hi = longint'(counter_reads[k].refused_hi);
      end else begin
        counter_window(counter_reads[k].index, counter_reads[k].read_at,
                       counter_reads[k].clear_at, lo, hi);
      end
      if (longint'(counter_reads[k].value) < lo || longint'(counter_reads[k].value) > hi)
        fail($sformatf({"counter %s read in cycle %0d is %0d, the events from the clear in ",
                        "cycle %0d give %0d to %0d"}, counter_name(counter_reads[k].index),
                       counter_reads[k].read_at,
                       counter_reads[k].value, counter_reads[k].clear_at, lo, hi));
      counter_reads_checked++;
    end
    counter_reads.delete();
  endfunction

  // Reads of these counters must be pinned to one value by the model.
  bit counter_exact[ZqCounters];

  function automatic void check_exact_reads();
    longint lo, hi, records;
    foreach (counter_reads[k]) begin
      if (!counter_exact[counter_reads[k].index]) continue;
      counter_window(counter_reads[k].index, counter_reads[k].read_at, counter_reads[k].clear_at,
                     lo, hi);
      if (lo != hi)
        fail($sformatf("counter %s read in cycle %0d: the model gives %0d to %0d, not one value",
                       counter_name(counter_reads[k].index), counter_reads[k].read_at, lo, hi));
      if (counter_reads[k].index <= ZqCntExtra || counter_reads[k].index == ZqCntLeak) begin
        records = records_counted(counter_reads[k].index, counter_reads[k].read_at,
                                  counter_reads[k].clear_at);
        if (longint'(counter_reads[k].value) != records)
          fail($sformatf("counter %s read in cycle %0d is %0d, the feedback records give %0d",
                         counter_name(counter_reads[k].index), counter_reads[k].read_at,
                         counter_reads[k].value, records));
      end
    end
  endfunction

  // COUNTER TIMING TEST
  // Points on every clock make events of the chosen counters in most cycles,
  // and clears and reads at random phases land among them, so a counter that
  // counted an event one cycle early or late, or a clear one cycle off, reads
  // one off. The reads are held to one value, from the model and, for statuses
  // and leaks, from the feedback records.
  //   1. LATE points that leak (round start is complete) and UNMAPPED points.
  //   2. Every 20th point opens a round 16 ahead of the last, which force-closes
  //      16 rounds with missing checks: 31 timeout erasures handed over one
  //      round per cycle, at cycles fixed by the force-close. UNMAPPED points
  //      fill the other cycles.
  //   3. Resynchronisations: two out-of-range points 30 cycles apart.
  task automatic counter_timing_reads(input int targets[$]);
    /* verilator no_inline_task */
    logic [31:0] value;
    logic [1:0] resp;
    while (u_source.busy()) begin
      u_axil.max_delay = $urandom_range(4, 0);
      wait_cycles($urandom_range(30, 0));
      if ($urandom_range(5, 0) == 0) begin
        u_axil.write(ZqRegCtrl, {29'd0, 1'b1, 1'b0, 1'b1}, resp);
        if (resp != ZqRespOkay) fail($sformatf("CTRL clear answered %0d", resp));
        note_clear();
      end else begin
        read_counter_timed(targets[$urandom_range(targets.size() - 1, 0)], value);
      end
    end
  endtask

  task automatic test_counter_timing();
    logic [15:0] start;
    logic [15:0] round;
    logic [63:0] points[$];
    logic [63:0] leaked;
    int channel;
    int reads;
    bit found;

    reset_block();
    start = 16'($urandom);
    // an odd seed gives the three-state channels a leakage state
    bring_up(2, 0, 3000, 16, start, 64'($urandom) | 64'd1, 3, 4.0);
    keep_fb_log = 1;
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkAlways);
    channel = unmapped_channel();
    foreach (counter_exact[i]) counter_exact[i] = 0;
    counter_exact[ZqCntUnmapped] = 1;
    counter_exact[ZqCntLate] = 1;
    counter_exact[ZqCntLeak] = 1;
    counter_exact[ZqCntTimeout] = 1;
    counter_exact[ZqCntResync] = 1;
    counter_exact[ZqCntSkippedRounds] = 1;
    send_rounds(start, 1);
    u_source.wait_idle();
    wait_cycles(60);

    // 1. leaking LATE points and UNMAPPED points
    leaked = leak_point(check_channel[0], start, 1'b1, found);
    if (!found) fail("no leaking point found");
    repeat (3000)
      points.push_back($urandom_range(1, 0) ? leaked :
                       make_point(channel, 16'($urandom), 1'b0, 0, 0));
    foreach (points[k]) u_source.push(points[k]);
    points.delete();
    counter_timing_reads('{ZqCntUnmapped, ZqCntLate, ZqCntLeak});

    // 2. force-closes, 16 rounds every 20 cycles
    round = start + 16'd1;
    for (int k = 0; k < 150; k++) begin
      u_source.push(make_point(check_channel[0], round + 16'(16 * k), 1'b0, 0, 0));
      repeat (19) u_source.push(make_point(channel, 16'($urandom), 1'b0, 0, 0));
    end
    counter_timing_reads('{ZqCntTimeout, ZqCntUnmapped});
    round += 16'(16 * 150);

    // 3. resynchronisations
    for (int k = 0; k < 60; k++) begin
      round += 16'(100);
      u_source.push(make_point(check_channel[0], round, 1'b0, 0, 0));
      repeat (14) u_source.push(make_point(channel, 16'($urandom), 1'b0, 0, 0));
      u_source.push(make_point(check_channel[1], round, 1'b0, 0, 0));
      repeat (14) u_source.push(make_point(channel, 16'($urandom), 1'b0, 0, 0));
    end
    counter_timing_reads('{ZqCntResync, ZqCntSkippedRounds, ZqCntUnmapped});

    // the counters are cleared at a quiet point, so the end of the run checks them exactly
    wait_cycles(cfg_timeout + 200);
    wait_output_empty();
    while (u_source.acc_data.size() != 0) @(posedge clk);
    reads = counter_reads.size();
    foreach (counter_exact[i]) begin
      int n = 0;
      logic [31:0] top = 0;
      if (!counter_exact[i]) continue;
      foreach (counter_reads[k])
        if (counter_reads[k].index == i) begin
          n++;
          if (counter_reads[k].value > top) top = counter_reads[k].value;
        end
      $display("counter timing: %s read %0d times, up to %0d", counter_name(i), n, top);
      if (n < 10 || top == 0) fail($sformatf("counter %s read %0d times, up to %0d",
                                              counter_name(i), n, top));
    end
    check_exact_reads();
    check_counter_reads();
    clear_counters();
    finish_run();
    $display("counter timing: %0d reads checked", reads);
    if (reads < 200) fail($sformatf("only %0d counter reads", reads));
  endtask
