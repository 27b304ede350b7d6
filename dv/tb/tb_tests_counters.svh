  // STATUS COUNTERS OF THE OTHER RECORDS
  // As the counter timing test, for CNT_DUPLICATE, CNT_EXTRA and
  // CNT_OUT_OF_RANGE (D of 4). A regular round is held open one check short,
  // and duplicates of its first check, data points of it and out-of-range
  // points follow on every clock in random order. The out-of-range rounds
  // alternate 2,000 apart, so no two of them pair.
  task automatic test_counter_statuses();
    /* verilator no_inline_task */
    logic [15:0] start;
    logic [15:0] open;
    logic [63:0] points[$];
    int reads;
    bit upper = 0;

    reset_block();
    start = 16'($urandom);
    bring_up(2, 1, 200000, 16, start, 64'($urandom), 2, 0.0);
    keep_fb_log = 1;
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkAlways);
    foreach (counter_exact[i]) counter_exact[i] = 0;
    counter_exact[ZqCntDuplicate] = 1;
    counter_exact[ZqCntExtra] = 1;
    counter_exact[ZqCntOutOfRange] = 1;
    send_rounds(start, 1);
    u_source.wait_idle();
    wait_cycles(60);

    open = start + 16'd1;
    points.push_back(shot_point(check_channel[0], open, 1'b0));
    repeat (8000) begin
      case ($urandom_range(2, 0))
        0: points.push_back(shot_point(check_channel[0], open, 1'b0));
        1: points.push_back(shot_point(data_channel[0], open, 1'b0));
        default: begin
          points.push_back(shot_point(check_channel[1], open + (upper ? 16'd3000 : 16'd1000),
                                      1'b0));
          upper = !upper;
        end
      endcase
    end
    foreach (points[k]) u_source.push(points[k]);
    points.delete();
    counter_timing_reads('{ZqCntDuplicate, ZqCntExtra, ZqCntOutOfRange});
    u_source.push(shot_point(check_channel[1], open, 1'b0));

    wait_cycles(200);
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
      $display("counter statuses: %s read %0d times, up to %0d", counter_name(i), n, top);
      if (n < 10 || top == 0) fail($sformatf("counter %s read %0d times, up to %0d",
                                              counter_name(i), n, top));
    end
    check_exact_reads();
    check_counter_reads();
    clear_counters();
    finish_run();
    if (frame_of(open) == null) fail("no frame for the round held open");
    $display("counter statuses: %0d reads checked", reads);
    if (reads < 200) fail($sformatf("only %0d counter reads", reads));
  endtask

  // CNT_STAT_SKIPPED WITHIN ITS BOUND
  // The statistics are frozen, so every labelled record is skipped, and one
  // arrives on every clock. Reads and counter clears land at random phases.
  // A read accepted in cycle R after a clear accepted in cycle A must count
  // every record whose feedback cycle e has A + 5 <= e and e + 16 <= R, and
  // none with e + 16 < A + 5 or e > R.
  typedef struct {
    longint unsigned read_at;
    longint clear_at;
    logic [31:0] value;
  } skipped_read_t;

  task automatic test_stat_skipped_timing();
    /* verilator no_inline_task */
    logic [15:0] start;
    logic [63:0] point;
    logic [1:0] resp;
    logic [31:0] value;
    skipped_read_t reads[$];
    longint events[$];
    longint clear_at = -1;
    longint from, sure, possible, exact;
    int fits = 0;
    string delays = "";

    reset_block();
    start = 16'($urandom);
    bring_up(2, 0, 4096, 16, start, 64'($urandom), 2, 0.0);
    keep_fb_log = 1;
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkAlways);
    stats_wait_clears();
    stats_ctrl(1);

    for (int r = 0; r < 3500; r++)
      for (int i = 0; i < check_count; i++) begin
        point = shot_point(check_channel[i], start + 16'(r), 1'b0);
        point[58:57] = 2'($urandom_range(2, 0));
        u_source.push(point);
      end
    while (u_source.busy()) begin
      u_axil.max_delay = $urandom_range(4, 0);
      wait_cycles($urandom_range(30, 0));
      if ($urandom_range(5, 0) == 0) begin
        u_axil.write(ZqRegCtrl, {29'd0, 1'b1, 1'b0, 1'b1}, resp);
        if (resp != ZqRespOkay) fail($sformatf("CTRL clear answered %0d", resp));
        note_clear();
        clear_at = longint'(u_axil.accept_cycle);
      end else begin
        reg_read(StatsCntSkipped, value);
        reads.push_back('{read_at: u_axil.read_accept_cycle, clear_at: clear_at, value: value});
      end
    end
    u_axil.max_delay = 3;
    wait_cycles(100);
    while (u_source.acc_data.size() != 0) @(posedge clk);

    // feedback cycles of the labelled records
    foreach (fb_log[n])
      if (fb_log[n].record.status != ZqStUnmapped && !fb_log[n].record.erasure &&
          fb_log[n].point.prepared != 2'd3)
        events.push_back(longint'(fb_log[n].accepted) + fb_latency);
    if (events.size() != 2 * 3500)
      fail($sformatf("%0d labelled records, %0d points sent", events.size(), 2 * 3500));

    foreach (reads[k]) begin
      from = (reads[k].clear_at < 0) ? 0 : reads[k].clear_at + 5;
      sure = 0;
      possible = 0;
      foreach (events[n]) begin
        if (events[n] >= from && events[n] + 16 <= longint'(reads[k].read_at)) sure++;
        if (events[n] + 16 >= from && events[n] <= longint'(reads[k].read_at)) possible++;
      end
      if (longint'(reads[k].value) < sure || longint'(reads[k].value) > possible)
        fail($sformatf({"CNT_STAT_SKIPPED read in cycle %0d after the clear in cycle %0d is %0d, ",
                        "the records give %0d to %0d"}, reads[k].read_at, reads[k].clear_at,
                       reads[k].value, sure, possible));
    end

    // the delays that explain every read, for the log
    for (int delay = 0; delay <= 16; delay++) begin
      bit all = 1;
      foreach (reads[k]) begin
        from = (reads[k].clear_at < 0) ? 0 : reads[k].clear_at + 5;
        exact = 0;
        foreach (events[n])
          if (events[n] + delay >= from && events[n] + delay <= longint'(reads[k].read_at))
            exact++;
        if (exact != longint'(reads[k].value)) all = 0;
      end
      if (all) begin
        fits++;
        delays = {delays, $sformatf(" %0d", delay)};
      end
    end
    $display("stat skipped timing: %0d reads, %0d labelled records, constant delays that fit:%s",
             reads.size(), events.size(), fits != 0 ? delays : " none");
    if (reads.size() < 200) fail($sformatf("only %0d CNT_STAT_SKIPPED reads", reads.size()));
    clear_counters();
    finish_run();
  endtask
