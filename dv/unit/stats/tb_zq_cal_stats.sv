// Unit testbench of the statistics unit against a model of the moments, histogram and capture.
module tb_zq_cal_stats;

  import zq_pkg::*;

  localparam zq_cfg_t Cfg = ZqCfgIq;
  localparam int Entries = Cfg.channels * 3;
  localparam int RandomRecords = 30000;
  localparam longint SignedMax = (64'sd1 <<< 47) - 1;
  localparam longint SignedMin = -(64'sd1 <<< 47);
  localparam longint UnsignedMax = (64'sd1 <<< 48) - 1;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic res_valid = 1'b0;
  zq_result_t res = '0;
  zq_stats_ctrl_t ctrl = '0;
  zq_stats_status_t status;
  zq_stat_rd_req_t rd_req = '0;
  zq_stat_rd_rsp_t rd_rsp;
  zq_counter_inc_t inc;

  always #1 clk = !clk;

  zq_cal_stats #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .res_valid_i  (res_valid),
      .res_i        (res),
      .ctrl_i       (ctrl),
      .status_o     (status),
      .rd_req_i     (rd_req),
      .rd_rsp_o     (rd_rsp),
      .counter_inc_o(inc)
  );

  int errors = 0;
  int checks = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%s", what);
    end
  endfunction

  // MODEL
  // Inputs change on the falling edge, and the model takes a record with the settings and the
  // clear state of the same cycle.
  longint m_moment[Entries][6];
  longint unsigned m_bin[ZqHistBins];
  zq_capture_t m_capture[$];
  bit m_running = 1'b0;
  longint m_overflow = 0;
  longint m_skipped = 0;
  longint seen_overflow = 0;
  longint seen_skipped = 0;
  int saturations[6];
  longint cycle = 0;
  // A clear skips the records of exactly its length in cycles from its own cycle on. The clears
  // that reset starts are followed through the status instead.
  longint moments_clear_end = -1;
  longint hist_clear_end = -1;
  bit after_reset_clears = 1'b0;

  function automatic bit clearing_moments();
    return after_reset_clears ? cycle < moments_clear_end : status.clearing_moments;
  endfunction

  function automatic bit clearing_hist();
    return after_reset_clears ? cycle < hist_clear_end : status.clearing_hist;
  endfunction

  function automatic longint clamp(input longint value, input longint lo, input longint hi,
                                   inout bit hit);
    if (value > hi) begin
      hit = 1'b1;
      return hi;
    end
    if (value < lo) begin
      hit = 1'b1;
      return lo;
    end
    return value;
  endfunction

  function automatic int axis(input int value, input int offset, input int shift);
    int scaled = (value - offset) >>> shift;
    if (scaled < 0) return 0;
    if (scaled > 63) return 63;
    return scaled;
  endfunction

  function automatic void model_record(input zq_result_t r);
    bit labelled;
    bit hit;
    bit any;
    int e;
    int bin;
    longint i = longint'(r.rec.i);
    longint q = longint'(r.rec.q);
    longint delta[6];
    labelled = !(r.rec.status inside {ZqStUnmapped, ZqStOverrun}) && r.rec.prepared != 2'd3;

    // capture
    if (m_running && (!ctrl.capture_filter || r.rec.channel == ctrl.capture_channel)) begin
      m_capture.push_back('{i: r.rec.i, q: r.rec.q, channel: r.rec.channel, round: r.rec.round,
                          prepared: r.rec.prepared, status: r.rec.status, hard: r.hard,
                          leak: r.leak, erasure: r.erasure, llr: r.llr, bank: r.rec.bank,
                          timestamp: r.rec.timestamp[31:0]});
      if (m_capture.size() == 1024) m_running = 1'b0;
    end
    if (!labelled) return;

    // moments
    any = 1'b0;
    if (ctrl.freeze || clearing_moments()) begin
      m_skipped++;
    end else begin
      e = 3 * int'(r.rec.channel) + int'(r.rec.prepared);
      delta = '{1, i, q, i * i, q * q, i * q};
      for (int f = 0; f < 6; f++) begin
        hit = 1'b0;
        if (f inside {1, 2, 5})
          m_moment[e][f] = clamp(m_moment[e][f] + delta[f], SignedMin, SignedMax, hit);
        else m_moment[e][f] = clamp(m_moment[e][f] + delta[f], 0, UnsignedMax, hit);
        if (hit) saturations[f]++;
        any |= hit;
      end
    end

    // histogram
    if (!ctrl.freeze && !clearing_hist() &&
        r.rec.channel == ctrl.hist_channel &&
        (ctrl.hist_state == 2'd3 || r.rec.prepared == ctrl.hist_state)) begin
      bin = 64 * axis(int'(r.rec.q), int'(ctrl.offset_q), int'(ctrl.shift_q)) +
          axis(int'(r.rec.i), int'(ctrl.offset_i), int'(ctrl.shift_i));
      if (m_bin[bin] == 64'hFFFF_FFFF) any = 1'b1;
      else m_bin[bin]++;
    end
    if (any) m_overflow++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (!status.clearing_moments && !status.clearing_hist) after_reset_clears = 1'b1;
      if (ctrl.clear_moments) begin
        foreach (m_moment[e, f]) m_moment[e][f] = 0;
        moments_clear_end = cycle + Entries;
      end
      if (ctrl.clear_hist) begin
        foreach (m_bin[b]) m_bin[b] = 0;
        hist_clear_end = cycle + ZqHistBins;
      end
      if (after_reset_clears)
        check(
            status.clearing_moments == (cycle < moments_clear_end && !ctrl.clear_moments) &&
                  status.clearing_hist == (cycle < hist_clear_end && !ctrl.clear_hist),
            $sformatf(
            "cycle %0d: clear status %0b %0b", cycle, status.clearing_moments, status.clearing_hist
            ));
      if (ctrl.capture_arm) begin
        m_capture.delete();
        m_running = 1'b1;
      end
      if (res_valid) model_record(res);
      seen_overflow += longint'(inc[ZqCntStatOverflow]);
      seen_skipped += longint'(inc[ZqCntStatSkipped]);
      foreach (inc[k])
      if (!(k inside {ZqCntStatOverflow, ZqCntStatSkipped}))
        check(inc[k] == 0, $sformatf("increment of counter %0d", k));
    end
    cycle++;
  end

  // STIMULUS
  task automatic idle(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse(input bit moments, input bit hist, input bit arm);
    ctrl.clear_moments = moments;
    ctrl.clear_hist = hist;
    ctrl.capture_arm = arm;
    @(negedge clk);
    ctrl.clear_moments = 1'b0;
    ctrl.clear_hist = 1'b0;
    ctrl.capture_arm = 1'b0;
  endtask

  task automatic send(input int channel, input int state, input int i, input int q,
                      input zq_status_e st = ZqStNormal);
    res_valid = 1'b1;
    res = '0;
    res.rec.channel = 8'(channel);
    res.rec.prepared = 2'(state);
    res.rec.i = 16'(i);
    res.rec.q = 16'(q);
    res.rec.status = st;
    res.rec.round = 16'($urandom);
    res.rec.bank = 1'($urandom);
    res.rec.timestamp = {$urandom, $urandom};
    res.erasure = st inside {ZqStUnmapped, ZqStOverrun};
    if (!res.erasure) begin
      res.llr  = 8'($urandom_range(254, 0) - 127);
      res.hard = res.llr[7];
      res.leak = 1'($urandom_range(9, 0) == 0);
    end
    @(negedge clk);
    res_valid = 1'b0;
  endtask

  task automatic wait_clears();
    while (status.clearing_moments || status.clearing_hist) @(negedge clk);
  endtask

  task automatic read(input zq_stat_rd_e target, input int addr);
    rd_req.req = 1'b1;
    rd_req.target = target;
    rd_req.addr = 12'(addr);
    @(negedge clk);
    rd_req = '0;
    while (!rd_rsp.done) @(negedge clk);
  endtask

  task automatic check_moments(input int first, input int last);
    for (int e = first; e <= last; e++) begin
      read(ZqStatRdMoment, e);
      for (int f = 0; f < 6; f++)
      check(rd_rsp.moment[f] == 48'(m_moment[e][f]), $sformatf(
            "entry %0d field %0d: %h, expected %h", e, f, rd_rsp.moment[f], 48'(m_moment[e][f])));
    end
  endtask

  task automatic check_hist();
    for (int b = 0; b < ZqHistBins; b++) begin
      read(ZqStatRdHist, b);
      check(rd_rsp.bin == 32'(m_bin[b]), $sformatf(
            "bin %0d: %0d, expected %0d", b, rd_rsp.bin, m_bin[b]));
    end
  endtask

  task automatic check_capture();
    check(status.capture_count == 11'(m_capture.size()) && status.capture_running == m_running,
          $sformatf(
          "capture status %0d %0b, expected %0d %0b",
          status.capture_count,
          status.capture_running,
          m_capture.size(),
          m_running
          ));
    foreach (m_capture[n]) begin
      read(ZqStatRdCapture, n);
      check(rd_rsp.capture == m_capture[n], $sformatf(
            "capture %0d: %p, expected %p", n, rd_rsp.capture, m_capture[n]));
    end
  endtask

  task automatic check_counters();
    idle(8);
    check(seen_overflow == m_overflow && seen_skipped == m_skipped, $sformatf(
          "overflow %0d skipped %0d, expected %0d and %0d",
          seen_overflow,
          seen_skipped,
          m_overflow,
          m_skipped
          ));
  endtask

  // Products of both signs at random distances, so that records leave a limit right behind the
  // record that reached it
  task automatic toggle(input int channel, input int n);
    for (int k = 0; k < n; k++) begin
      if ($urandom_range(1, 0)) send(channel, 0, -32768, $urandom_range(100, 0) - 32768);
      else send(channel, 0, -32768, 32767 - $urandom_range(100, 0));
      if ($urandom_range(3, 0) == 0) idle($urandom_range(3, 1));
    end
  endtask

  // A look at the moments in mid-run, with the records in flight written first
  task automatic check_between(input int first, input int last);
    ctrl.freeze = 1'b1;
    check_moments(first, last);
    ctrl.freeze = 1'b0;
  endtask

  // Records on a few entries and bins, so that every forwarding distance meets itself
  task automatic random_traffic(input int n);
    for (int k = 0; k < n; k++) begin
      int channel = $urandom_range(3, 0);
      int state = $urandom_range(9, 0) == 0 ? 3 : $urandom_range(2, 0);
      zq_status_e st = ($urandom_range(
          19, 0
      ) == 0) ? ZqStUnmapped : zq_status_e'($urandom_range(
          5, 0
      ));
      if ($urandom_range(3, 0) == 0) idle($urandom_range(3, 1));
      send(channel, state, $urandom_range(65535, 0) - 32768, $urandom_range(1, 0) ? $urandom_range(
           65535, 0) - 32768 : $urandom_range(40, 0) - 20, st);
    end
  endtask

  // One entry driven to its limits, with other entries between its records at random distances
  task automatic saturate(input int channel, input int i, input int q, input int n);
    for (int k = 0; k < n; k++) begin
      send(channel, 0, i, q);
      if ($urandom_range(3, 0) == 0) send(channel + 1, $urandom_range(2, 0), i, q);
      if ($urandom_range(7, 0) == 0) send(channel, 1, -i, q);
      if ($urandom_range(15, 0) == 0) idle(1);
    end
  endtask

  // WATCHDOG
  initial begin
    repeat (5_000_000) @(posedge clk);
    $fatal(1, "tb_zq_cal_stats: timeout after %0d checks", checks);
  end

  // MAIN
  initial begin
    idle(3);
    rst_n = 1'b1;
    foreach (m_moment[e, f]) m_moment[e][f] = 0;
    foreach (m_bin[b]) m_bin[b] = 0;

    $display("test: clears after reset");
    check(status.clearing_moments && status.clearing_hist, "no clear running after reset");
    random_traffic(200);
    wait_clears();
    ctrl.freeze = 1'b1;
    check_moments(0, 20);
    check_moments(Entries - 3, Entries - 1);
    ctrl.freeze = 1'b0;

    $display("test: random records with forwarding");
    ctrl.freeze = 1'b1;
    idle(1);
    ctrl.hist_channel = 8'd1;
    ctrl.hist_state = 2'd3;
    ctrl.offset_i = -16'sd300;
    ctrl.offset_q = 16'sd2;
    ctrl.shift_i = 4'd10;
    ctrl.shift_q = 4'd0;
    idle(1);
    ctrl.freeze = 1'b0;
    pulse(1'b0, 1'b0, 1'b1);
    random_traffic(RandomRecords);
    ctrl.freeze = 1'b1;
    random_traffic(200);
    check_moments(0, 12);
    check_hist();
    check_capture();
    check_counters();

    $display("test: clears in mid-traffic and a filtered capture");
    ctrl.capture_filter = 1'b1;
    ctrl.capture_channel = 8'd2;
    ctrl.hist_state = 2'd1;
    idle(1);
    ctrl.freeze = 1'b0;
    fork
      random_traffic(6000);
      begin
        idle(500);
        pulse(1'b1, 1'b0, 1'b1);
        idle(1500);
        pulse(1'b0, 1'b1, 1'b0);
      end
    join
    ctrl.freeze = 1'b1;
    wait_clears();
    check_moments(0, 12);
    check_hist();
    check_capture();
    check_counters();

    $display("test: saturation");
    ctrl.hist_channel = 8'd20;
    ctrl.hist_state   = 2'd0;
    idle(1);
    ctrl.freeze = 1'b0;
    saturate(20, -32768, -32768, 140000);
    check_between(60, 65);
    toggle(20, 2000);
    check_between(60, 65);
    for (int k = 0; k < 4; k++) begin
      saturate(20, -32768, 32767, 3 + k);
      check_between(60, 65);
    end
    saturate(20, -32768, 32767, 300000);
    check_between(60, 65);
    toggle(20, 2000);
    check_between(60, 65);
    for (int k = 0; k < 4; k++) begin
      saturate(20, 32767, 32767, 3 + k);
      check_between(60, 65);
    end
    saturate(20, 32767, 32767, 20000);
    ctrl.freeze = 1'b1;
    check_moments(60, 65);
    check_hist();
    check_counters();
    foreach (saturations[f])
    $display("tb_zq_cal_stats: field %0d saturated %0d times", f, saturations[f]);
    check(saturations[3] > 0 && saturations[5] > 0, "no saturation reached");

    $display("tb_zq_cal_stats: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_zq_cal_stats: FAIL");
    $display("tb_zq_cal_stats: PASS");
    $finish;
  end

endmodule
