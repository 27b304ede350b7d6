  // REGISTERS OF THE ADC BUILD
  function automatic logic [31:0] feedline_word(int d, int b, int align);
    return {3'd0, 5'(align), 5'd0, 11'(b), 1'b0, 7'(d)};
  endfunction

  function automatic logic [15:0] param_addr(int channel, int state, int word);
    return ZqRegParamBase + 16'(64 * channel + 16 * state + 4 * word);
  endfunction

  task automatic expect_unlisted(input logic [15:0] addr);
    logic [31:0] data;
    reg_read(addr, data, ZqRespSlverr);
    if (data != 0) env_fail($sformatf("test: unlisted 0x%04h reads 0x%08h", addr, data));
    reg_write(addr, 32'h1, ZqRespSlverr);
  endtask

  task automatic expect_refused(input string what, input int expected);
    logic [31:0] value;
    counter_value(ZqCntRefused, value);
    expect_equal(what, longint'(value), expected);
  endtask

  task automatic kernel_select(input int f, input int tap, input int tone);
    reg_write(ZqRegKernelSelect, {18'd0, 2'(f), 1'b0, 3'(tone), 8'(tap)});
  endtask

  // After reset, with nothing configured: identity, reset values, listed
  // addresses, reserved bits, range refusals and the TIMEOUT and FEEDLINE
  // cross rule, none of them counted; the kernel window's read-modify-write
  // of one tone, and swaps that complete at once. Then, enabled with a long
  // window running: the counted refusals of static writes while not drained
  // and of shadow accesses and a second swap while a swap is pending, with
  // range refusals among them still not counted.
  task automatic test_adc_registers();
    zq_adc_setup_t setup;
    logic [31:0] data, taps[Tones];
    logic [31:0] status;
    bit ok;
    int refused, f, tap, k_shadow;

    env_reset(8);
    plan_reset();

    // identity and reset values
    reg_expect(ZqRegId, ZqIdValue);
    reg_expect(ZqRegBuild, 32'h0020_0401);
    reg_expect(RegVersion, VersionValue);
    reg_expect(RegOutOfStep, 32'h0);
    reg_expect(ZqRegFbLatency, 32'(ZqAdcFbLatency));
    reg_expect(ZqRegStatus, 32'h2);
    reg_expect(ZqRegCtrl, 32'h0);
    reg_expect(ZqRegSwap, 32'h0);
    reg_expect(ZqRegRSwap, 32'h0);
    reg_expect(ZqRegTimeout, 32'(ZqTimeoutReset));
    reg_expect(ZqRegDepth, 32'd16);
    reg_expect(ZqRegRoundStart, 32'd0);
    reg_expect(ZqRegMapCounts, 32'd0);
    reg_expect(ZqRegWindow, 32'd0);
    reg_expect(ZqRegKernelSelect, 32'd0);
    for (int i = 0; i < Feedlines; i++) begin
      reg_expect(ZqRegFeedlineBase + 16'(4 * i), feedline_word(4, 60, 0));
      reg_expect(ZqRegKernelLenBase + 16'(4 * i), 32'd1);
    end
    for (int c = 0; c < Channels; c++) begin
      reg_expect(ZqRegOutShiftBase + 16'(4 * c), 32'd0);
      reg_expect(ZqRegFreqBase + 16'(4 * c), 32'd0);
      reg_expect(ZqRegPhaseBase + 16'(4 * c), 32'd0);
      reg_expect(ZqRegMapBase + 16'(4 * c), 32'd0);
    end
    for (int i = 0; i < ZqCounters; i++) reg_expect(ZqRegCounterBase + 16'(4 * i), 32'd0);

    // addresses that are not listed, read-only registers and bad strobes
    expect_unlisted(16'h0034);
    expect_unlisted(16'h0088);
    expect_unlisted(16'h0202);
    expect_unlisted(16'h022A);
    expect_unlisted(16'h022C);
    expect_unlisted(16'h0240);
    expect_unlisted(16'h027C);
    expect_unlisted(ZqRegMapBase + 16'(4 * Channels));
    expect_unlisted(ZqRegMapBase + 16'(4 * 255));
    expect_unlisted(param_addr(Channels, 0, 0));
    expect_unlisted(param_addr(255, 2, 3));
    reg_write(ZqRegBuild, 32'h0, ZqRespSlverr);
    reg_write(RegVersion, 32'h0, ZqRespSlverr);
    reg_expect(RegVersion, VersionValue);
    reg_write(ZqRegFbLatency, 32'h0, ZqRespSlverr);
    reg_write(ZqRegStatus, 32'h0, ZqRespSlverr);
    reg_write(ZqRegRSwap, 32'h0, ZqRespSlverr);
    reg_write(ZqRegWindow, 32'h0, ZqRespSlverr);
    reg_write(ZqRegFeedlineBase, feedline_word(5, 60, 0), ZqRespSlverr, 4'b0111);
    reg_write(ZqRegKernelData, 32'h0, ZqRespSlverr, 4'b0011);
    reg_expect(ZqRegFeedlineBase, feedline_word(4, 60, 0));

    // ENABLE with no check mapped
    reg_write(ZqRegCtrl, 32'h1, ZqRespSlverr);
    reg_expect(ZqRegCtrl, 32'h0);

    // reserved bits
    reg_write(ZqRegFeedlineBase + 16'd4, feedline_word(5, 60, 31) | 32'hE0F8_0080);
    reg_expect(ZqRegFeedlineBase + 16'd4, feedline_word(5, 60, 31));
    reg_write(ZqRegKernelLenBase + 16'd4, 32'hFFFF_0005);
    reg_expect(ZqRegKernelLenBase + 16'd4, 32'd5);
    reg_write(ZqRegOutShiftBase + 16'd12, 32'hFFFF_FFEF);
    reg_expect(ZqRegOutShiftBase + 16'd12, 32'd47);
    reg_write(ZqRegKernelSelect, 32'hFFFF_FFFF);
    reg_expect(ZqRegKernelSelect, 32'h0000_37FF);
    reg_write(ZqRegFreqBase + 16'd8, 32'hDEAD_BEEF);
    reg_expect(ZqRegFreqBase + 16'd8, 32'hDEAD_BEEF);
    reg_write(ZqRegPhaseBase + 16'd124, 32'h8000_0001);
    reg_expect(ZqRegPhaseBase + 16'd124, 32'h8000_0001);
    reg_write(ZqRegTimeout, 32'hFF00_1000);
    reg_expect(ZqRegTimeout, 32'h0000_1000);
    reg_write(ZqRegDepth, 32'hFFFF_FFE4);
    reg_expect(ZqRegDepth, 32'd4);

    // range refusals of the ADC registers
    reg_write(ZqRegFeedlineBase, feedline_word(3, 80, 0), ZqRespSlverr);
    reg_write(ZqRegFeedlineBase, feedline_word(65, 4, 0), ZqRespSlverr);
    reg_write(ZqRegFeedlineBase, feedline_word(4, 0, 0), ZqRespSlverr);
    reg_write(ZqRegFeedlineBase, feedline_word(4, 59, 0), ZqRespSlverr);
    reg_write(ZqRegFeedlineBase, feedline_word(64, 76, 0), ZqRespSlverr);
    reg_write(ZqRegFeedlineBase, feedline_word(4, 1201, 0), ZqRespSlverr);
    reg_write(ZqRegFeedlineBase, feedline_word(0, 60, 0), ZqRespSlverr);
    reg_expect(ZqRegFeedlineBase, feedline_word(4, 60, 0));
    reg_write(ZqRegKernelLenBase, 32'd0, ZqRespSlverr);
    reg_write(ZqRegKernelLenBase, 32'd257, ZqRespSlverr);
    reg_write(ZqRegKernelLenBase, 32'd256);
    reg_expect(ZqRegKernelLenBase, 32'd256);
    reg_write(ZqRegOutShiftBase, 32'd48, ZqRespSlverr);
    reg_write(ZqRegOutShiftBase, 32'd63, ZqRespSlverr);
    reg_expect(ZqRegOutShiftBase, 32'd0);
    reg_write(ZqRegTimeout, 32'd0, ZqRespSlverr);
    reg_write(ZqRegDepth, 32'd0, ZqRespSlverr);
    reg_write(ZqRegDepth, 32'd17, ZqRespSlverr);
    reg_write(param_addr(3, 3, 0), 32'h1234, ZqRespSlverr);
    reg_read(param_addr(3, 3, 1), data, ZqRespSlverr);

    // the cross rule of TIMEOUT and FEEDLINE
    reg_write(ZqRegFeedlineBase, feedline_word(4, 1200, 0));
    reg_write(ZqRegTimeout, 32'd1263, ZqRespSlverr);
    reg_write(ZqRegTimeout, 32'd1264);
    reg_write(ZqRegFeedlineBase + 16'd8, feedline_word(4, 1200, 3));
    reg_write(ZqRegFeedlineBase, feedline_word(4, 60, 0));
    reg_write(ZqRegFeedlineBase + 16'd8, feedline_word(4, 60, 0));
    reg_write(ZqRegFeedlineBase + 16'd4, feedline_word(4, 60, 0));
    reg_write(ZqRegTimeout, 32'd123, ZqRespSlverr);
    reg_write(ZqRegTimeout, 32'd124);
    reg_write(ZqRegFeedlineBase + 16'd12, feedline_word(4, 61, 0), ZqRespSlverr);
    reg_write(ZqRegTimeout, 32'd500);
    reg_write(ZqRegFeedlineBase + 16'd8, feedline_word(5, 349, 0), ZqRespSlverr);
    reg_write(ZqRegFeedlineBase + 16'd8, feedline_word(7, 250, 0), ZqRespSlverr);
    reg_write(ZqRegFeedlineBase + 16'd8, feedline_word(7, 249, 0));
    reg_expect(ZqRegFeedlineBase + 16'd8, feedline_word(7, 249, 0));
    reg_write(ZqRegTimeout, 32'd499, ZqRespSlverr);
    reg_expect(ZqRegTimeout, 32'd500);
    expect_refused("CNT_REFUSED after range refusals", 0);

    // one tone of a kernel word by read-modify-write
    f = $urandom_range(Feedlines - 1, 0);
    tap = $urandom_range(255, 0);
    for (int t = 0; t < Tones; t++) begin
      taps[t] = $urandom;
      kernel_select(f, tap, t);
      reg_write(ZqRegKernelData, taps[t]);
    end
    kernel_select((f + 1) % Feedlines, tap, 3);
    reg_write(ZqRegKernelData, ~taps[3]);
    taps[5] = $urandom;
    kernel_select(f, tap, 5);
    reg_write(ZqRegKernelData, taps[5]);
    for (int t = 0; t < Tones; t++) begin
      kernel_select(f, tap, t);
      reg_expect(ZqRegKernelData, taps[t]);
    end
    kernel_select((f + 1) % Feedlines, tap, 3);
    reg_expect(ZqRegKernelData, ~taps[3]);

    // swaps with no round opened complete at once; shadow values follow the bank
    reg_write(ZqRegKernelLenBase + 16'd8, 32'd77);
    reg_write(ZqRegSwap, 32'h1);
    wait_cycles(10);
    reg_expect(ZqRegStatus, 32'hA);
    reg_expect(ZqRegSwap, 32'h0);
    reg_expect(ZqRegRSwap, 32'h0);
    reg_expect(ZqRegCounterBase + 16'(4 * int'(ZqCntSwaps)), 32'd1);
    reg_expect(ZqRegKernelLenBase + 16'd8, 32'd1);
    reg_expect(ZqRegKernelLenBase, 32'd1);
    reg_expect(ZqRegOutShiftBase + 16'd12, 32'd0);
    kernel_select(f, tap, 2);
    reg_write(ZqRegKernelData, ~taps[2]);
    reg_expect(ZqRegKernelData, ~taps[2]);
    reg_write(ZqRegSwap, 32'h1);
    wait_cycles(10);
    reg_expect(ZqRegStatus, 32'h2);
    reg_expect(ZqRegCounterBase + 16'(4 * int'(ZqCntSwaps)), 32'd2);
    reg_expect(ZqRegKernelLenBase + 16'd8, 32'd77);
    reg_expect(ZqRegKernelLenBase, 32'd256);
    reg_expect(ZqRegOutShiftBase + 16'd12, 32'd47);
    kernel_select(f, tap, 2);
    reg_expect(ZqRegKernelData, taps[2]);
    expect_refused("CNT_REFUSED before any counted refusal", 0);

    // counted refusals while enabled, and while a swap is pending
    setup = env_default_setup();
    all_checks(setup);
    set_window(setup, 0, 4, 1200, 0);
    setup.timeout = timeout_for(setup, 100);
    begin_run(setup);
    refused = 0;
    read_status(status);
    if (status[1] || !status[0]) env_fail($sformatf("test: STATUS 0x%08h while enabled", status));
    reg_write(ZqRegFeedlineBase + 16'd4, feedline_word(5, 60, 0), ZqRespSlverr);
    reg_write(ZqRegFreqBase + 16'd12, 32'h1234_5678, ZqRespSlverr);
    reg_write(ZqRegPhaseBase + 16'd20, 32'h1234_5678, ZqRespSlverr);
    reg_write(ZqRegTimeout, 32'd5000, ZqRespSlverr);
    reg_write(ZqRegDepth, 32'd8, ZqRespSlverr);
    reg_write(ZqRegRoundStart, 32'd7, ZqRespSlverr);
    reg_write(ZqRegMapBase + 16'd8, 32'h0, ZqRespSlverr);
    refused += 7;
    reg_write(ZqRegFeedlineBase + 16'd4, feedline_word(3, 80, 0), ZqRespSlverr);
    reg_write(ZqRegTimeout, 32'd0, ZqRespSlverr);
    reg_write(ZqRegDepth, 32'd17, ZqRespSlverr);
    reg_expect(ZqRegFeedlineBase, feedline_word(4, 1200, 0));
    expect_refused("CNT_REFUSED after static writes while enabled", refused);
    reg_read(ZqRegKernelLenBase + 16'd4, data);
    k_shadow = int'(data[8:0]);
    reg_write(ZqRegKernelLenBase + 16'd4, 32'(k_shadow));

    // a long old-bank window holds the swap pending
    window_after(0, 0, 8'hff, int'(cur.round_start), 1'b0, 0);
    env_wait_accepted(0);
    wait_cycles(20);
    env_swap(ok);
    if (!ok) env_fail("test: swap refused with none pending");
    read_status(status);
    if (!status[2]) env_fail("test: swap complete with an old-bank window running");
    reg_read(param_addr(0, 0, 0), data, ZqRespSlverr);
    if (data != 0) env_fail("test: refused PARAM read returns data");
    reg_write(param_addr(0, 1, 3), 32'h0, ZqRespSlverr);
    reg_read(ZqRegKernelLenBase + 16'd4, data, ZqRespSlverr);
    reg_write(ZqRegKernelLenBase + 16'd4, 32'(k_shadow), ZqRespSlverr);
    reg_read(ZqRegOutShiftBase + 16'd40, data, ZqRespSlverr);
    reg_write(ZqRegOutShiftBase + 16'd40, 32'd3, ZqRespSlverr);
    kernel_select(2, 9, 4);
    reg_expect(ZqRegKernelSelect, {18'd0, 2'd2, 1'b0, 3'd4, 8'd9});
    reg_read(ZqRegKernelData, data, ZqRespSlverr);
    reg_write(ZqRegKernelData, 32'h0, ZqRespSlverr);
    reg_write(ZqRegSwap, 32'h1, ZqRespSlverr);
    reg_write(ZqRegFreqBase, 32'h0, ZqRespSlverr);
    refused += 10;
    reg_write(RegOutOfStep, 32'hf);
    reg_expect(RegOutOfStep, 32'h0);
    reg_write(ZqRegKernelLenBase + 16'd4, 32'd0, ZqRespSlverr);
    reg_write(ZqRegOutShiftBase + 16'd40, 32'd48, ZqRespSlverr);
    reg_write(param_addr(0, 3, 3), 32'h0, ZqRespSlverr);
    reg_write(ZqRegDepth, 32'd0, ZqRespSlverr);
    read_status(status);
    if (!status[2])
      env_fail("test: the refusals outlasted the pending swap; the test needs a longer window");
    expect_refused("CNT_REFUSED after refusals while a swap is pending", refused);
    env_wait_swap_done(5_000);
    drain_all();
    expect_refused("CNT_REFUSED after the drain", refused);

    // a clean run for the closing comparison
    setup = env_default_setup();
    begin_run(setup);
    for (int r = 0; r < 4; r++) begin
      send_round(int'(cur.round_start) + r, 1'b0, $urandom_range(20, 0));
      pace();
    end
    drain_all();
  endtask

  // RESET IN MID-TRAFFIC
  // Rounds, OVERRUN triggers and a stalled or slow decoder fill the block,
  // then reset falls at a random cycle, for 1 to 12 cycles. In the first
  // cycle after the release a register read and a trigger are offered; the
  // read is answered with the reset value, and the trigger waits for ENABLE.
  task automatic test_adc_reset_traffic();
    zq_adc_setup_t setup;
    logic [31:0] data;
    longint unsigned span;
    int round, f_first;
    bit ok;
    setup = env_default_setup();
    for (int f = 0; f < Feedlines; f++)
      set_window(setup, f, 4 + 2 * f, (240 + $urandom_range(1200, 0)) / (4 + 2 * f),
                 $urandom_range(31, 0));
    setup.timeout = timeout_for(setup, 200);
    begin_run(setup);

    for (int rep = 0; rep < 6; rep++) begin
      case (rep % 3)
        0: env_set_tready(SinkNever);
        1: env_set_tready(SinkRandom, 30);
        default: env_set_tready(SinkAlways);
      endcase
      if (rep == 2) begin
        env_load_shadow(64'($urandom));
        send_round(int'(cur.round_start), 1'b0, 0);
        env_wait_accepted(-1);
        env_swap(ok);
      end

      // traffic queued ahead, then reset at a random cycle inside it
      round = int'(cur.round_start) + 1;
      for (int r = 0; r < 10; r++) begin
        send_round(round++, (r % 4) == 3, $urandom_range(60, 0));
        if ($urandom_range(2, 0) == 0) begin
          f_first = $urandom_range(Feedlines - 1, 0);
          overrun_into(f_first, $urandom_range(window_len(f_first) - 1, 4), $urandom_range(255, 0),
                       round - 1, 1'b0, $urandom_range(3, 0), ok);
        end
      end
      span = plan_last[0];
      for (int f = 1; f < Feedlines; f++) if (plan_last[f] > span) span = plan_last[f];
      span = span + 400 - cycle;
      wait_cycles((rep == 5) ? 1 : $urandom_range(int'(span), 30));
      // a read and a trigger offered from the first cycle after the release
      f_first = $urandom_range(Feedlines - 1, 0);
      fork
        env_reset((rep == 4) ? 1 : $urandom_range(12, 1));
        begin
          @(posedge rst_n);
          env_trigger(f_first, $urandom_range(3, 0), 8'hff, int'(setup.round_start), 1'b0, 0, 0);
          reg_read(ZqRegId, data);
        end
      join
      plan_reset();
      if (data != ZqIdValue) env_fail($sformatf("test: ID reads 0x%08h after reset", data));
      reg_expect(ZqRegStatus, 32'h2);
      wait_cycles(30);
      if (env_queued(f_first) != 1) env_fail("test: trigger accepted before ENABLE");
      env_set_tready(SinkAlways);
      env_configure(setup);
      env_wait_accepted(f_first);
      plan_end[f_first] = 4 * env_last_accept(f_first) + longint'(window_len(f_first)) + 31 + 3;
      plan_last[f_first] = env_last_accept(f_first);
    end

    for (int r = 1; r < 6; r++) begin
      send_round(int'(cur.round_start) + r, 1'b0, $urandom_range(30, 0));
      pace();
    end
    drain_all();
  endtask
