  // STATISTICS REGISTER MONITOR
  // Every statistics access is given to the model from the bus, whichever
  // task made it. A write reaches the model in the first cycle of its
  // b_valid, which is the cycle its take-effect rule counts from.
  logic [15:0] stats_aw_addr = '0;
  logic [31:0] stats_w_data = '0;
  logic [3:0] stats_w_strb = '0;
  logic [63:0] stats_aw_cycle = '0;
  logic [63:0] stats_w_cycle = '0;
  logic [15:0] stats_ar_addr = '0;
  logic [63:0] stats_ar_cycle = '0;
  bit stats_b_waiting = 0;  // b_valid already high in the cycle before
  int stats_errors_seen = 0;
  longint unsigned stats_refused = 0;  // counted statistics refusals since reset

  function automatic bit stats_address(input logic [15:0] addr);
    return (addr >= 16'h0080 && addr < 16'h0400) || addr >= 16'h8000;
  endfunction

  function automatic void stats_sync();
    int total;
    total = zqs_errors();
    if (total != stats_errors_seen) begin
      errors += total - stats_errors_seen;
      $error("[%0d] statistics model: %0d new errors, last: %s", cycle, total - stats_errors_seen,
             zqs_last_error());
      stats_errors_seen = total;
    end
  endfunction

  function automatic void stats_count_refusal(input int counted);
    if (counted == 0) return;
    refused_min++;
    refused_max++;
    stats_refused++;
  endfunction

  function automatic void stats_on_record(input zq_feedback_t record, input zq_point_t point);
    zqs_record(cycle, int'(record.channel), int'($signed(point.i)), int'($signed(point.q)),
               int'(point.prepared), int'(record.status), int'(record.round),
               int'($signed(record.llr)), int'(record.hard), int'(record.leak),
               int'(record.erasure), int'(record.bank), record.timestamp);
  endfunction

  always @(posedge rst_n) begin
    zqs_reset();
    stats_refused = 0;
  end

  always @(posedge clk) begin
    int counted;
    if (!rst_n) begin
      stats_b_waiting <= 1'b0;
    end else begin
      void'(zqs_tick(cycle));
      if (axil_req.aw_valid && axil_rsp.aw_ready) begin
        stats_aw_addr = axil_req.aw_addr;
        stats_aw_cycle = cycle;
      end
      if (axil_req.w_valid && axil_rsp.w_ready) begin
        stats_w_data = axil_req.w_data;
        stats_w_strb = axil_req.w_strb;
        stats_w_cycle = cycle;
      end
      if (axil_rsp.b_valid && !stats_b_waiting) begin
        if (stats_address(stats_aw_addr)) begin
          void'(zqs_write(cycle, int'(stats_aw_addr), stats_w_data, int'(stats_w_strb),
                          int'(axil_rsp.b_resp), counted));
          stats_count_refusal(counted);
        end else if (stats_aw_addr == ZqRegCtrl && stats_w_strb == 4'hf && stats_w_data[2] &&
                     axil_rsp.b_resp == ZqRespOkay) begin
          zqs_clear_counters((stats_aw_cycle > stats_w_cycle) ? stats_aw_cycle : stats_w_cycle,
                             cycle);
          stats_refused = 0;
        end
      end
      stats_b_waiting <= axil_rsp.b_valid && !axil_req.b_ready;
      if (axil_req.ar_valid && axil_rsp.ar_ready) begin
        stats_ar_addr = axil_req.ar_addr;
        stats_ar_cycle = cycle;
      end
      if (axil_rsp.r_valid && axil_req.r_ready && stats_address(stats_ar_addr)) begin
        void'(zqs_read(stats_ar_cycle, cycle, int'(stats_ar_addr), axil_rsp.r_data,
                       int'(axil_rsp.r_resp), counted));
        stats_count_refusal(counted);
      end
      stats_sync();
    end
  end

  // STATISTICS ACCESS
  task automatic stats_write(input logic [15:0] addr, input logic [31:0] data,
                             input logic [1:0] expected = ZqRespOkay,
                             input logic [3:0] strb = 4'hf);
    logic [1:0] resp;
    u_axil.write(addr, data, resp, strb);
    if (resp != expected)
      fail($sformatf("statistics write 0x%04h <= 0x%08h answered %0d, expected %0d", addr, data,
                     resp, expected));
  endtask

  task automatic stats_read(input logic [15:0] addr, output logic [31:0] data,
                            input logic [1:0] expected = ZqRespOkay);
    logic [1:0] resp;
    u_axil.read(addr, data, resp);
    if (resp != expected)
      fail($sformatf("statistics read 0x%04h answered %0d, expected %0d", addr, resp, expected));
  endtask

  task automatic stats_ctrl(input bit freeze, input bit clear_moments = 0, input bit clear_hist = 0,
                            input logic [1:0] expected = ZqRespOkay);
    stats_write(StatsCtrl, {29'd0, clear_hist, clear_moments, freeze}, expected);
  endtask

  // Polls STATS_STATUS until no clear runs; the model bounds each clear's
  // end by the first read that no longer shows it.
  task automatic stats_wait_clears(input int unsigned limit = 20000);
    logic [31:0] status;
    int unsigned start = 32'(cycle);
    do begin
      stats_read(StatsStatus, status);
      if (32'(cycle) - start > limit) begin
        fail("statistics clear still running");
        return;
      end
    end while (status[1:0] != 0);
  endtask

  task automatic stats_freeze();
    stats_wait_clears();
    if (zqs_frozen() == 0) stats_ctrl(1);
  endtask

  task automatic stats_set_hist(input int channel, input int state, input int offset_i,
                                input int offset_q, input int shift_i, input int shift_q);
    stats_write(StatsHistSelect, {22'd0, 2'(state), 8'(channel)});
    stats_write(StatsHistOffset, {16'(offset_q), 16'(offset_i)});
    stats_write(StatsHistShift, {20'd0, 4'(shift_q), 4'd0, 4'(shift_i)});
  endtask

  // Offsets that put the channel's state means inside the 64 x 64 grid
  function automatic void hist_fit(input int channel, input int shift, output int offset_i,
                                   output int offset_q);
    int lo_i = 32767;
    int lo_q = 32767;
    int unsigned word;
    for (int s = 0; s < ZqStates; s++) begin
      word = zqm_read_param(swap_bank, channel, s, 0);
      if (int'($signed(word[15:0])) < lo_i) lo_i = int'($signed(word[15:0]));
      if (int'($signed(word[31:16])) < lo_q) lo_q = int'($signed(word[31:16]));
    end
    offset_i = lo_i - (8 << shift);
    offset_q = lo_q - (8 << shift);
    if (offset_i < -32768) offset_i = -32768;
    if (offset_q < -32768) offset_q = -32768;
  endfunction

  task automatic stats_random_hist(input int channel);
    int shift_i, shift_q, offset_i, offset_q, dummy;
    shift_i = $urandom_range(10, 4);
    shift_q = $urandom_range(10, 4);
    hist_fit(channel, shift_i, offset_i, dummy);
    hist_fit(channel, shift_q, dummy, offset_q);
    stats_set_hist(channel, $urandom_range(3, 0), offset_i, offset_q, shift_i, shift_q);
  endtask

  // BULK COMPARISON
  int unsigned stats_words[StatsMomentWords];
  int unsigned stats_bins[StatsBins];
  int unsigned stats_compares = 0;

  // Every snapshot word of every channel and state, and every bin, read
  // while frozen and compared with the model.
  task automatic stats_compare(input bit moments = 1, input bit hist = 1);
    logic [31:0] data;
    int unsigned delay;
    stats_freeze();
    delay = u_axil.max_delay;
    u_axil.max_delay = 0;
    if (moments) begin
      for (int e = 0; e < StatsEntries; e++) begin
        stats_write(StatsMomentSelect, {22'd0, 2'(e % 3), 8'(e / 3)});
        for (int k = 0; k < 12; k++) begin
          stats_read(StatsMomentBase + 16'(4 * k), data);
          stats_words[12*e+k] = data;
        end
      end
      void'(zqs_check_moments(stats_words));
    end
    if (hist) begin
      for (int b = 0; b < StatsBins; b++) begin
        stats_read(StatsHistBase + 16'(4 * b), data);
        stats_bins[b] = data;
      end
      void'(zqs_check_hist(stats_bins));
    end
    u_axil.max_delay = delay;
    stats_compares++;
    stats_sync();
  endtask

  // Moment field f of one entry, as read from the last compare
  function automatic longint stats_field(input int channel, input int state, input int f);
    int e = 3 * channel + state;
    logic [47:0] raw;
    raw = {stats_words[12*e+2*f+1][15:0], stats_words[12*e+2*f]};
    return (f == 0 || f == 3 || f == 4) ? longint'(raw) : longint'($signed(raw));
  endfunction

  // The counters once every record has reached the unit
  task automatic stats_check_counters();
    logic [31:0] value;
    wait_cycles(40);
    stats_read(StatsCntOverflow, value);
    if (zqs_counter_check(0, value) != 0)
      fail($sformatf("CNT_STAT_OVERFLOW %0d, model %0d to %0d", value, zqs_counter_lo(0),
                     zqs_counter_hi(0)));
    stats_read(StatsCntSkipped, value);
    if (zqs_counter_check(1, value) != 0)
      fail($sformatf("CNT_STAT_SKIPPED %0d, model %0d to %0d", value, zqs_counter_lo(1),
                     zqs_counter_hi(1)));
    stats_sync();
  endtask

  // CAPTURE
  task automatic capture_arm(input bit filter = 0, input int channel = 0);
    stats_write(StatsCaptureCtrl, {16'd0, 8'(channel), 6'd0, filter, 1'b1});
  endtask

  task automatic capture_wait_full(input int unsigned limit = 200000);
    logic [31:0] status;
    int unsigned start = 32'(cycle);
    do begin
      stats_read(StatsCaptureStatus, status);
      if (32'(cycle) - start > limit) begin
        fail($sformatf("capture still running with %0d records", status[10:0]));
        return;
      end
    end while (status[16]);
  endtask

  // Reads every stored record; the model checks them once it has seen the
  // records of the cycles around each read.
  task automatic capture_read_all();
    logic [31:0] status;
    logic [31:0] data;
    int unsigned delay;
    stats_read(StatsCaptureStatus, status);
    if (status[16]) fail("capture read with the capture running");
    delay = u_axil.max_delay;
    u_axil.max_delay = 0;
    for (int n = 0; n < int'(status[10:0]); n++)
      for (int w = 0; w < 4; w++) stats_read(StatsCaptureBase + 16'(16 * n + 4 * w), data);
    u_axil.max_delay = delay;
    wait_cycles(40);
    stats_sync();
  endtask

  // An unfiltered capture that still runs is refused, then filled with
  // points of a disabled channel, then read.
  task automatic capture_finish(input logic [15:0] round);
    logic [31:0] status;
    logic [31:0] data;
    int channel;
    stats_read(StatsCaptureStatus, status);
    if (status[16]) begin
      stats_read(StatsCaptureBase + 16'h30, data, ZqRespSlverr);
      channel = unmapped_channel();
      for (int n = int'(status[10:0]); n < StatsCaptureDepth + 8; n++)
        u_source.push(make_point(channel, round, 1'b0, n, -n, n % 4));
      capture_wait_full();
    end
    capture_read_all();
  endtask

  // END OF TEST
  // Every test ends with the moments, the histogram and the two counters
  // compared, and with no capture read or ambiguous record left unchecked.
  task automatic stats_end_check();
    stats_compare();
    stats_check_counters();
    wait_cycles(40);
    if (zqs_pending_checks() != 0)
      fail($sformatf("%0d capture reads never checked", zqs_pending_checks()));
    if (zqs_ambiguous() != 0)
      fail($sformatf("%0d records still ambiguous after the compare", zqs_ambiguous()));
    stats_sync();
    $display("%s", $sformatf({"statistics: %0d labelled records, %0d taken by the histogram, ",
                              "%0d settled after a reset clear, %0d compares, %0d refusals ",
                              "counted"}, zqs_labelled(), zqs_hist_taken(), zqs_settled(),
                             stats_compares, stats_refused));
  endtask

  // TRAFFIC
  // A point of a mapped channel with a label drawn from 0 to 3
  function automatic logic [63:0] labelled_point(input int channel, input logic [15:0] round,
                                                 input bit final_round);
    logic [63:0] point;
    point = shot_point(channel, round, final_round);
    point[58:57] = 2'($urandom_range(3, 0));
    return point;
  endfunction

  // Rounds of every mapped channel with extra entries that still carry a
  // label: duplicates, late points, data points in regular rounds and
  // points of disabled channels.
  task automatic stats_traffic(inout logic [15:0] round, input int rounds,
                               input int final_every = 7);
    logic [63:0] points[$];
    bit final_round;
    int channel;
    for (int k = 0; k < rounds; k++) begin
      final_round = (k % final_every) == final_every - 1;
      round_points(round, final_round, points);
      if ($urandom_range(7, 0) == 0)
        points.push_back(labelled_point(check_channel[$urandom_range(check_count - 1, 0)], round,
                                        final_round));
      if ($urandom_range(7, 0) == 0)
        points.push_back(labelled_point(check_channel[$urandom_range(check_count - 1, 0)],
                                        round - 16'd60, 1'b0));
      if (data_count > 0 && !final_round && $urandom_range(7, 0) == 0)
        points.push_back(labelled_point(data_channel[$urandom_range(data_count - 1, 0)], round,
                                        1'b0));
      channel = unmapped_channel();
      if (channel >= 0 && $urandom_range(7, 0) == 0)
        points.push_back(make_point(channel, round, 1'b0, $urandom_range(65535, 0) - 32768,
                                    $urandom_range(65535, 0) - 32768, $urandom_range(3, 0)));
      push_points(points);
      round++;
    end
  endtask

  task automatic stats_traffic_idle();
    u_source.wait_idle();
    wait_cycles(40);
  endtask

  // One check channel, so every point is a round of its own and the
  // records leave at one per clock.
  task automatic stats_one_channel(output int channel, output logic [15:0] round);
    reset_block();
    round = 16'($urandom);
    bring_up(1, 0, 1000, 16, round, 64'($urandom), 0, 0.0);
    channel = check_channel[0];
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkAlways);
    stats_wait_clears();
  endtask

  function automatic logic [63:0] fixed_point(input int channel, inout logic [15:0] round,
                                              input int i, input int q, input int label);
    logic [63:0] point;
    point = make_point(channel, round, 1'b0, i, q, label);
    round++;
    return point;
  endfunction

  // TESTS
  // Random traffic over many channels with swaps, input gaps and a random
  // sink, compared in four phases with new histogram settings and a new
  // capture each time.
  task automatic test_stats_moments();
    logic [15:0] round;
    logic [15:0] r_swap;
    bit loaded, taken;
    reset_block();
    round = 16'($urandom);
    bring_up($urandom_range(24, 8), $urandom_range(4, 0), 3000, $urandom_range(16, 4), round,
             64'($urandom), 0, 0.0);
    stats_wait_clears();
    for (int phase = 0; phase < 4; phase++) begin
      stats_freeze();
      stats_random_hist(check_channel[$urandom_range(check_count - 1, 0)]);
      stats_ctrl(0);
      u_source.gap_percent = $urandom_range(40, 0);
      set_random_sink();
      stats_traffic(round, 10);
      capture_arm();
      stats_traffic(round, 30);
      load_shadow(loaded);
      if (loaded) swap_after_load(taken, r_swap);
      stats_traffic(round, 40);
      stats_traffic_idle();
      stats_compare();
      stats_check_counters();
      capture_finish(round);
    end
    stats_ctrl(0);
    stats_traffic(round, 20);
    finish_run();
  endtask

  // The selected channel at one record per clock, in runs that hit one bin
  // back to back and in spreads over the whole grid, with every label.
  task automatic test_stats_hist_rate();
    int channel;
    logic [15:0] round;
    logic [63:0] points[$];
    int i, q, label;
    int settings[3][5] = '{'{3, -2048, -2048, 6, 6}, '{1, -32768, -32768, 10, 10},
                           '{0, 1000, -500, 0, 3}};
    stats_one_channel(channel, round);
    foreach (settings[k]) begin
      stats_freeze();
      stats_set_hist(channel, settings[k][0], settings[k][1], settings[k][2], settings[k][3],
                     settings[k][4]);
      stats_ctrl(0, 0, 1);
      stats_wait_clears();
      for (int n = 0; n < 12000; n++) begin
        if (n % 64 == 0) begin
          i = $urandom_range(65535, 0) - 32768;
          q = $urandom_range(65535, 0) - 32768;
          label = $urandom_range(3, 0);
        end
        if (n % 3000 < 1000) points.push_back(fixed_point(channel, round, i, q, label));
        else if (n % 3000 < 2000)
          points.push_back(fixed_point(channel, round, $urandom_range(65535, 0) - 32768,
                                       $urandom_range(65535, 0) - 32768, $urandom_range(3, 0)));
        else
          points.push_back(fixed_point(channel, round, settings[k][1] +
                                       $urandom_range(64 << settings[k][3], 0) - 8,
                                       settings[k][2] + $urandom_range(64 << settings[k][4], 0) - 8,
                                       $urandom_range(3, 0)));
        if (points.size() >= 256) push_points(points);
      end
      push_points(points);
      stats_traffic_idle();
      stats_compare();
    end
    finish_run();
  endtask

  // Records of one moment entry on every clock, and SUM_II, SUM_QQ and
  // SUM_IQ growing by their largest steps
  task automatic test_stats_back_to_back();
    int channel;
    logic [15:0] round;
    logic [63:0] points[$];
    int count;
    stats_one_channel(channel, round);
    stats_compare();
    stats_ctrl(0);

    // one entry, largest products
    count = 5000;
    for (int n = 0; n < count; n++) points.push_back(fixed_point(channel, round, -32768, 32767, 1));
    push_points(points);
    stats_traffic_idle();
    stats_compare();
    if (stats_field(channel, 1, 0) != count ||
        stats_field(channel, 1, 1) != -32768 * longint'(count) ||
        stats_field(channel, 1, 3) != longint'(count) << 30 ||
        stats_field(channel, 1, 4) != 32767 * 32767 * longint'(count) ||
        stats_field(channel, 1, 5) != -32768 * 32767 * longint'(count))
      fail($sformatf("state 1 after %0d equal records: count %0d, SUM_I %0d, SUM_II %0d", count,
                     stats_field(channel, 1, 0), stats_field(channel, 1, 1),
                     stats_field(channel, 1, 3)));
    stats_ctrl(0);

    // alternating entries, then pairs and triples
    for (int n = 0; n < 6000; n++)
      points.push_back(fixed_point(channel, round, $urandom_range(65535, 0) - 32768,
                                   $urandom_range(65535, 0) - 32768,
                                   n < 2000 ? n % 2 : (n < 4000 ? (n / 2) % 3 : (n / 3) % 2 * 2)));
    push_points(points);
    stats_traffic_idle();
    stats_compare();
    finish_run();
  endtask

  // SUM_IQ of one entry saturates after 2^17 records of I = Q = -32768, and
  // SUM_II and SUM_QQ after 2^18. COUNT and SUM_I would need 2^32 records
  // and a bin 2^32, which is out of reach.
  task automatic test_stats_saturation();
    int channel;
    logic [15:0] round;
    logic [63:0] points[$];
    logic [31:0] value;
    int count = 262_200;
    stats_one_channel(channel, round);
    for (int n = 0; n < count; n++) begin
      points.push_back(fixed_point(channel, round, -32768, -32768, 2));
      if (points.size() >= 256) push_points(points);
    end
    push_points(points);
    stats_traffic_idle();
    stats_compare();
    if (stats_field(channel, 2, 0) != count || stats_field(channel, 2, 3) != 48'hffff_ffff_ffff ||
        stats_field(channel, 2, 4) != 48'hffff_ffff_ffff ||
        stats_field(channel, 2, 5) != 48'h7fff_ffff_ffff ||
        stats_field(channel, 2, 1) != -32768 * longint'(count))
      fail("moment fields after saturation");
    stats_read(StatsCntOverflow, value);
    if (value != 32'(count - 131071))
      fail($sformatf("CNT_STAT_OVERFLOW %0d after %0d records, expected %0d", value, count,
                     count - 131071));
    finish_run();
  endtask

  // Freezes and clears at random times in dense traffic, a second clear
  // while one runs, STATUS polled to the end of each clear
  task automatic test_stats_freeze_clear();
    logic [15:0] round;
    logic [31:0] status;
    int action;
    reset_block();
    round = 16'($urandom);
    bring_up($urandom_range(12, 4), $urandom_range(2, 0), 3000, 16, round, 64'($urandom), 0,
             0.0);
    stats_wait_clears();
    stats_freeze();
    stats_random_hist(check_channel[0]);
    stats_ctrl(0);
    u_source.gap_percent = 5;
    for (int step = 0; step < 24; step++) begin
      fork
        stats_traffic(round, $urandom_range(120, 20));
        begin
          wait_cycles($urandom_range(600, 10));
          action = $urandom_range(5, 0);
          if (action >= 2 && action <= 4) stats_wait_clears();
          case (action)
            0: stats_ctrl(1);
            1: stats_ctrl(0);
            2: begin
              stats_ctrl(zqs_frozen() != 0, 1, 0);
              stats_ctrl(zqs_frozen() != 0, 1, 0, ZqRespSlverr);
            end
            3: begin
              stats_ctrl(zqs_frozen() != 0, 0, 1);
              stats_ctrl(zqs_frozen() != 0, 0, 1, ZqRespSlverr);
              stats_ctrl(zqs_frozen() != 0, 1, 0);
            end
            4: stats_ctrl(zqs_frozen() != 0, 1, 1);
            default: begin
              stats_read(StatsStatus, status);
              stats_wait_clears();
            end
          endcase
        end
      join
      if (step % 6 == 5) begin
        stats_traffic_idle();
        stats_compare();
        stats_check_counters();
        stats_ctrl(0);
      end
    end
    finish_run();
  endtask

  // Capture armed in mid-traffic, with and without the channel filter,
  // re-armed while it runs, its filter changed without an arm, and read
  // while it runs
  task automatic test_stats_capture();
    logic [15:0] round;
    logic [31:0] data;
    int channel;
    reset_block();
    round = 16'($urandom);
    bring_up($urandom_range(16, 6), $urandom_range(3, 1), 3000, 16, round, 64'($urandom), 0, 0.0);
    stats_wait_clears();
    u_source.gap_percent = 10;
    set_random_sink();

    // no filter, armed while points flow
    fork
      stats_traffic(round, 150);
      begin
        wait_cycles($urandom_range(400, 100));
        capture_arm();
        stats_read(StatsCaptureCtrl, data);
        stats_read(StatsCaptureBase + 16'h10, data, ZqRespSlverr);
        capture_wait_full();
      end
    join
    capture_read_all();

    // one channel, re-armed twice while running
    channel = check_channel[$urandom_range(check_count - 1, 0)];
    fork
      stats_traffic(round, 1500);
      begin
        wait_cycles($urandom_range(300, 50));
        capture_arm(1, channel);
        wait_cycles($urandom_range(3000, 500));
        stats_read(StatsCaptureBase, data, ZqRespSlverr);
        capture_arm(1, channel);
        wait_cycles($urandom_range(2000, 100));
        capture_arm(1, channel);

        // filter and channel changed without an arm
        wait_cycles($urandom_range(600, 100));
        stats_write(StatsCaptureCtrl, {16'd0, 8'(check_channel[0]), 6'd0, 1'b1, 1'b0});
        wait_cycles($urandom_range(600, 100));
        stats_write(StatsCaptureCtrl, {16'd0, 8'(channel), 6'd0, 1'b0, 1'b0});
        capture_wait_full();
      end
    join
    capture_read_all();

    // filter on a disabled channel: UNMAPPED records are captured too
    channel = unmapped_channel();
    capture_arm(1, channel);
    for (int n = 0; n < 1100; n++)
      u_source.push(make_point(channel, round, 1'b0, n, -n, n % 4));
    stats_traffic(round, 10);
    capture_wait_full();
    capture_read_all();
    finish_run();
  endtask

  // One labelled record per clock, each with its own I, across freeze and
  // unfreeze writes, clears of the moments, of the histogram and of both,
  // so that SUM_I tells exactly which records a write reached
  task automatic test_stats_clear_edge();
    int channel;
    logic [15:0] round;
    logic [63:0] points[$];
    stats_one_channel(channel, round);
    stats_freeze();
    stats_set_hist(channel, 3, -1600, -1600, 6, 6);
    stats_ctrl(0);
    for (int step = 0; step < 6; step++) begin
      for (int n = 0; n < 3000; n++)
        points.push_back(fixed_point(channel, round, n - 1500, 1500 - n, (n / 700) % 3));
      fork
        push_points(points);
        begin
          wait_cycles($urandom_range(900, 300));
          case (step)
            0: begin
              stats_ctrl(1);
              wait_cycles($urandom_range(400, 1));
              stats_ctrl(0);
            end
            1: stats_ctrl(0, 1, 0);
            2: stats_ctrl(0, 0, 1);
            3: stats_ctrl(0, 1, 1);
            4: begin
              stats_ctrl(1, 1, 0);
              wait_cycles($urandom_range(1200, 1));
              stats_ctrl(0);
            end
            default: begin
              stats_ctrl(1, 0, 1);
              wait_cycles($urandom_range(1200, 1));
              stats_ctrl(0);
            end
          endcase
        end
      join
      stats_traffic_idle();
      stats_compare();
      stats_check_counters();
      if (step == 2) begin
        clear_counters();
        stats_check_counters();
      end
      stats_ctrl(0);
    end
    finish_run();
  endtask

  // Records with label 3 and UNMAPPED records with labels 0 to 2 change no
  // moment and no bin, and frozen they add no skip
  task automatic test_stats_unlabelled();
    logic [15:0] round;
    logic [63:0] points[$];
    logic [63:0] point;
    int channel;
    reset_block();
    round = 16'($urandom);
    bring_up(8, 2, 3000, 16, round, 64'($urandom), 0, 0.0);
    stats_wait_clears();
    stats_freeze();
    stats_set_hist(check_channel[0], 3, -32768, -32768, 10, 10);
    stats_ctrl(0);
    u_source.gap_percent = 10;
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < 60; k++) begin
        round_points(round, 1'b0, points);
        foreach (points[n]) points[n][58:57] = 2'd3;
        channel = unmapped_channel();
        for (int u = 0; u < 4; u++)
          points.push_back(make_point(channel, round, 1'b0, $urandom_range(65535, 0) - 32768,
                                      $urandom_range(65535, 0) - 32768, u % 3));
        push_points(points);
        round++;
      end
      stats_traffic_idle();
      if (zqs_labelled() != 0) fail("the model counts a labelled record");
      stats_compare();
      stats_check_counters();
      // frozen for the second pass
    end
    stats_ctrl(0);
    stats_traffic(round, 30);
    finish_run();
  endtask

  // Accesses that meet updates: reads and settings while not frozen, clear
  // requests while that clear runs (refused whole), capture reads while it
  // runs, values the block must refuse without counting, with points flowing
  // throughout
  task automatic test_stats_access();
    logic [15:0] round;
    logic [31:0] data;
    logic [1:0] resp;
    logic [15:0] read_only[$] = '{StatsCntOverflow, StatsCntSkipped, StatsStatus,
                                  StatsCaptureStatus, StatsMomentBase, StatsMomentBase + 16'h2c,
                                  StatsHistBase, StatsHistBase + 16'h3ffc, StatsCaptureBase,
                                  16'hfffc};
    reset_block();

    // reset values
    stats_wait_clears();
    stats_read(StatsCtrl, data);
    stats_read(StatsStatus, data);
    stats_read(StatsHistSelect, data);
    stats_read(StatsHistOffset, data);
    stats_read(StatsHistShift, data);
    stats_read(StatsCaptureCtrl, data);
    stats_read(StatsCaptureStatus, data);
    stats_read(StatsMomentSelect, data);
    stats_check_counters();

    round = 16'($urandom);
    bring_up(10, 2, 3000, 16, round, 64'($urandom), 0, 0.0);
    u_source.gap_percent = 5;
    fork
      stats_traffic(round, 400);
      begin
        // not frozen: statistics reads and settings refused and counted
        stats_read(StatsHistBase + 16'h40, data, ZqRespSlverr);
        stats_read(StatsMomentBase, data);
        stats_write(StatsMomentSelect, 32'h0001, ZqRespSlverr);
        stats_write(StatsHistSelect, 32'h0105, ZqRespSlverr);
        stats_write(StatsHistOffset, 32'h1234_5678, ZqRespSlverr);
        stats_write(StatsHistShift, 32'h0303, ZqRespSlverr);
        stats_read(StatsHistSelect, data);
        stats_read(StatsHistShift, data);

        // refused before any state check and not counted
        foreach (read_only[k]) stats_write(read_only[k], $urandom, ZqRespSlverr);
        stats_write(StatsCtrl, 32'h1, ZqRespSlverr, 4'b0001);
        stats_write(StatsCaptureCtrl, 32'h1, ZqRespSlverr, 4'b1110);
        stats_read(16'h0124, data, ZqRespSlverr);
        stats_read(16'h0142, data, ZqRespSlverr);

        // frozen: settings taken, a state of 3 refused without a count
        stats_ctrl(1);
        stats_read(StatsStatus, data);
        stats_write(StatsMomentSelect, 32'h0300, ZqRespSlverr);
        stats_write(StatsMomentSelect, {22'd0, 2'd2, 8'(check_channel[1])});
        for (int k = 0; k < 12; k++) stats_read(StatsMomentBase + 16'(4 * k), data);
        stats_set_hist(check_channel[0], 2, -3000, 2000, 7, 9);
        stats_read(StatsHistSelect, data);
        stats_read(StatsHistOffset, data);
        stats_read(StatsHistShift, data);

        // clears meeting clears and reads
        stats_ctrl(1, 1, 0);
        stats_ctrl(1, 1, 0, ZqRespSlverr);
        stats_ctrl(1, 0, 0);
        stats_read(StatsMomentBase + 16'h14, data);
        stats_write(StatsMomentSelect, 32'h0, ZqRespSlverr);
        stats_read(StatsHistBase, data);
        stats_ctrl(1, 0, 1);
        stats_read(StatsHistBase + 16'h100, data, ZqRespSlverr);
        stats_ctrl(1, 1, 1, ZqRespSlverr);
        stats_ctrl(0, 0, 1, ZqRespSlverr);
        stats_read(StatsStatus, data);

        // a write asking for the running clear is refused whole, even when the
        // other clear alone would be allowed
        do stats_read(StatsStatus, data); while (data[0]);
        if (!data[1]) fail("histogram clear ended before the moments clear");
        stats_ctrl(1, 1, 1, ZqRespSlverr);
        stats_write(StatsMomentSelect, 32'h0001);
        stats_wait_clears();
        stats_read(StatsHistBase + 16'h100, data);
        stats_write(StatsMomentSelect, 32'h0);
        stats_ctrl(0);

        // capture of a channel with no points stays running
        capture_arm(1, unmapped_channel());
        stats_read(StatsCaptureBase + 16'h20, data, ZqRespSlverr);
        stats_read(StatsCaptureStatus, data);
        stats_read(StatsCaptureBase, data, ZqRespSlverr);
      end
    join
    stats_traffic_idle();
    stats_compare();
    // the capture still runs, so stop it with a full one
    capture_arm();
    stats_traffic(round, 120);
    capture_wait_full();
    capture_read_all();
    finish_run();
  endtask

  // Reset while a clear runs, then accesses from the first cycle after the
  // release: the reset starts both clears, and reads of the moments and bins
  // are refused until they end and the unit is frozen
  task automatic test_stats_reset();
    logic [15:0] round;
    logic [31:0] data;
    logic [1:0] resp;
    reset_block();
    round = 16'($urandom);
    bring_up(6, 1, 3000, 16, round, 64'($urandom), 0, 0.0);
    stats_wait_clears();
    u_source.gap_percent = 5;
    stats_traffic(round, 100);
    stats_traffic_idle();
    stats_ctrl(0, 1, 1);
    wait_cycles($urandom_range(600, 100));

    // reset in mid-clear, read in the first cycle after the release
    @(negedge clk);
    u_source.flush();
    rst_n = 1'b0;
    may_accept = 0;
    must_accept = 0;
    repeat (5) @(posedge clk);
    clear_state();
    zqm_reset();
    zqm_set_static(cfg_timeout, cfg_depth, 32'(cfg_round_start));
    @(negedge clk);
    rst_n = 1'b1;
    u_axil.max_delay = 0;
    u_axil.read(StatsStatus, data, resp);
    if (resp != ZqRespOkay || data[1:0] != 2'b11 || data[2])
      fail($sformatf("first STATS_STATUS after reset: 0x%08h response %0d", data, resp));
    stats_read(StatsHistBase, data, ZqRespSlverr);
    stats_ctrl(1, 0, 1, ZqRespSlverr);
    stats_ctrl(1);
    stats_read(StatsHistBase, data, ZqRespSlverr);
    stats_write(StatsMomentSelect, 32'h0, ZqRespSlverr);
    u_axil.max_delay = 3;
    stats_wait_clears();
    stats_compare();
    stats_check_counters();

    // a new map, then traffic
    stats_ctrl(0);
    round = 16'($urandom);
    bring_up(6, 1, 3000, 16, round, 64'($urandom), 0, 0.0);
    stats_traffic(round, 100);
    finish_run();
  endtask

  // Labelled records at one per clock from a few hundred cycles after reset,
  // across the ends of both clears that reset starts
  task automatic test_stats_reset_traffic();
    int channel;
    logic [15:0] round;
    logic [63:0] points[$];
    for (int pass = 0; pass < 2; pass++) begin
      reset_block();
      round = 16'($urandom);
      bring_up(1, 0, 1000, 16, round, 64'($urandom), 0, 0.0);
      channel = check_channel[0];
      u_source.gap_percent = 0;
      u_sink.set_mode(SinkAlways);
      stats_ctrl(1);
      stats_set_hist(channel, 3, -32768, -32768, 10, 10);
      stats_ctrl(0);
      if (cycle > 700) fail($sformatf("traffic starts at cycle %0d, after the moments clear", cycle));
      for (int n = 0; n < 5000; n++) begin
        points.push_back(fixed_point(channel, round, $urandom_range(65535, 0) - 32768,
                                     $urandom_range(65535, 0) - 32768, n % 3));
        if (points.size() >= 256) push_points(points);
      end
      push_points(points);
      stats_traffic_idle();
      stats_compare();
      stats_check_counters();
      finish_run();
    end
  endtask

  // DISPATCH
  task automatic run_stats_test(input string name);
    case (name)
      "stats_moments": test_stats_moments();
      "stats_hist_rate": test_stats_hist_rate();
      "stats_back_to_back": test_stats_back_to_back();
      "stats_saturation": test_stats_saturation();
      "stats_freeze_clear": test_stats_freeze_clear();
      "stats_capture": test_stats_capture();
      "stats_unlabelled": test_stats_unlabelled();
      "stats_access": test_stats_access();
      "stats_reset": test_stats_reset();
      "stats_clear_edge": test_stats_clear_edge();
      "stats_reset_traffic": test_stats_reset_traffic();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
