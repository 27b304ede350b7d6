  // REFUSED ACCESSES
  int refusals = 0;  // refusals the test expects CNT_REFUSED to hold

  task automatic expect_refusal(input string what, input logic [1:0] resp, input bit counted);
    if (resp != ZqRespSlverr) env_fail($sformatf("test: %s answered %0d, expected SLVERR", what, resp));
    if (counted) begin
      refusals++;
      env_refused++;
    end
  endtask

  task automatic refused_write(input logic [15:0] addr, input logic [31:0] data,
                               input bit counted);
    logic [1:0] resp;
    u_axil.write(addr, data, resp);
    expect_refusal($sformatf("write 0x%04h <= 0x%08h", addr, data), resp, counted);
  endtask

  // Statistics accesses go through the statistics model as well, which
  // judges the response and the count on its own.
  task automatic refused_stats_write(input logic [15:0] addr, input logic [31:0] data,
                                     input bit counted);
    logic [1:0] resp;
    int model_counted;
    u_axil.write(addr, data, resp);
    model_errors(zqs_write(u_axil.response_cycle, int'(addr), data, 15, int'(resp),
                           model_counted) == 0 ? 0 : 1,
                 $sformatf("statistics write 0x%04h: %s", addr, zqs_last_error()));
    if (model_counted != int'(counted))
      env_fail($sformatf("test: the statistics model counts write 0x%04h as %0d", addr,
                         model_counted));
    expect_refusal($sformatf("write 0x%04h <= 0x%08h", addr, data), resp, counted);
  endtask

  task automatic refused_stats_read(input logic [15:0] addr);
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned issued;
    int model_counted;
    issued = cycle;
    u_axil.read(addr, data, resp);
    model_errors(zqs_read(issued, cycle, int'(addr), data, int'(resp), model_counted) == 0 ? 0 : 1,
                 $sformatf("statistics read 0x%04h: %s", addr, zqs_last_error()));
    if (data != 0) env_fail($sformatf("test: refused read 0x%04h returns 0x%08h", addr, data));
    expect_refusal($sformatf("read 0x%04h", addr), resp, 1'b1);
  endtask

  // A register against the block model's value.
  task automatic expect_model_reg(input logic [15:0] addr);
    int known;
    logic [31:0] expected;
    expected = zqma_read_reg(int'(addr), known);
    if (known == 0) env_fail($sformatf("test: the model does not know register 0x%04h", addr));
    reg_expect(addr, expected);
  endtask

  task automatic expect_stats_reg(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    logic [1:0] resp;
    stats_read(addr, data, resp);
    if (resp != ZqRespOkay || data != expected)
      env_fail($sformatf("test: register 0x%04h reads 0x%08h (response %0d), expected 0x%08h",
                         addr, data, resp, expected));
  endtask

  task automatic expect_snapshot(input logic [31:0] words[12], input string when);
    logic [31:0] data;
    logic [1:0] resp;
    for (int k = 0; k < 12; k++) begin
      stats_read(ZqRegMomentBase + 16'(4 * k), data, resp);
      if (data != words[k])
        env_fail($sformatf("test: MOMENT[%0d] reads 0x%08h %s, the snapshot held 0x%08h", k, data,
                           when, words[k]));
    end
  endtask

  task automatic wait_records(input longint unsigned count);
    longint unsigned start;
    start = all_records();
    while (all_records() < start + count) @(posedge clk);
  endtask

  task automatic rounds_of_traffic(inout int round, input int rounds);
    repeat (rounds) begin
      send_round(round++, 1'b0, $urandom_range(30, 0));
      pace();
    end
  endtask

  // REFUSALS OF THE SHARED REGISTER FILE
  // Each access is refused by the first check that applies to it. Value
  // refusals (TIMEOUT of 0, MOMENT_SELECT state 3 or a channel past the last, a
  // map index collision while drained) are not counted, and come before the
  // state checks: a TIMEOUT of 0
  // while enabled and a MOMENT_SELECT state of 3 while not frozen or while the
  // moments clear runs stay uncounted. Statistics refusals (settings and
  // MOMENT_SELECT written and bins read while not frozen, capture reads while
  // it runs, a clear while it runs) are counted. Refused writes read back
  // unchanged, and CNT_REFUSED is held to the test's own count after every
  // group.
  task automatic test_adc_refusals();
    zq_adc_setup_t setup;
    logic [31:0] snapshot[12];
    logic [31:0] data, hist_select, hist_offset, hist_shift, moment_select;
    logic [1:0] resp;
    longint unsigned best;
    int saved_delay;
    int round, hist_channel, moment_channel, moment_state, other_channel, collide_check;
    int collide_data;

    setup = env_default_setup();
    setup.timeout = 3000;
    begin_run(setup);
    refusals = 0;
    round = int'(cur.round_start);

    // histogram settings while frozen, then a first run for real moments
    hist_channel = $urandom_range(23, 0);
    hist_select = 32'(hist_channel) | (32'd3 << 8);
    hist_offset = {16'hF000, 16'hF000};
    hist_shift = 32'h0000_0909;
    env_stats_ctrl(1'b1);
    stats_write(ZqRegHistSelect, hist_select);
    stats_write(ZqRegHistOffset, hist_offset);
    stats_write(ZqRegHistShift, hist_shift);
    env_stats_ctrl(1'b0);
    rounds_of_traffic(round, 12);
    drain_all();

    // snapshot of a filled entry
    env_stats_ctrl(1'b1);
    env_stats_wait_clears();
    moment_channel = $urandom_range(23, 0);
    moment_state = 0;
    best = 0;
    for (int s = 0; s < ZqStates; s++) begin
      if (zqs_moment_word(moment_channel, s, 0) > best) begin
        best = zqs_moment_word(moment_channel, s, 0);
        moment_state = s;
      end
    end
    expect_at_least("labelled records of the snapshot's entry", longint'(best), 1);
    moment_select = 32'(moment_channel) | (32'(moment_state) << 8);
    stats_write(ZqRegMomentSelect, moment_select);
    for (int k = 0; k < 12; k++) begin
      stats_read(ZqRegMomentBase + 16'(4 * k), data, resp);
      snapshot[k] = data;
      if (data != zqs_moment_word(moment_channel, moment_state, k))
        env_fail($sformatf("test: MOMENT[%0d] of channel %0d state %0d is 0x%08h, model 0x%08h",
                           k, moment_channel, moment_state, data,
                           zqs_moment_word(moment_channel, moment_state, k)));
    end

    // drained and frozen: value refusals alone apply
    other_channel = (moment_channel + 1 + $urandom_range(22, 0)) % 24;
    refused_stats_write(ZqRegMomentSelect, 32'(other_channel) | (32'd3 << 8), 1'b0);
    expect_stats_reg(ZqRegMomentSelect, moment_select);
    expect_snapshot(snapshot, "after a refused MOMENT_SELECT of state 3");
    refused_stats_write(ZqRegMomentSelect, 32'(Channels + moment_channel), 1'b0);
    expect_stats_reg(ZqRegMomentSelect, moment_select);
    expect_snapshot(snapshot, "after a refused MOMENT_SELECT of a channel past the last");
    env_stats_ctrl(1'b0);
    refused_write(ZqRegTimeout, 32'h0, 1'b0);
    expect_model_reg(ZqRegTimeout);
    collide_check = $urandom_range(23, 0);
    data = map_word(ZqRoleCheck, (collide_check + 1) % 24, 200);
    if (zqma_map_collides(collide_check, data) == 0) env_fail("test: the model sees no collision");
    refused_write(ZqRegMapBase + 16'(4 * collide_check), data, 1'b0);
    expect_model_reg(ZqRegMapBase + 16'(4 * collide_check));
    collide_data = 24 + $urandom_range(7, 0);
    data = map_word(ZqRoleData, (collide_data - 24 + 1) % 8, 201);
    if (zqma_map_collides(collide_data, data) == 0) env_fail("test: the model sees no collision");
    refused_write(ZqRegMapBase + 16'(4 * collide_data), data, 1'b0);
    expect_model_reg(ZqRegMapBase + 16'(4 * collide_data));
    expect_model_reg(ZqRegMapCounts);
    expect_refused("CNT_REFUSED after value refusals while drained", refusals);

    // records flowing into a running capture, statistics not frozen
    env_enable(1);
    env_capture_arm(1'b0, 0);
    fork
      rounds_of_traffic(round, 60);
      begin
        wait_records(16);
        stats_read(ZqRegCaptureStatus, data, resp);
        if (!data[16]) env_fail("test: the capture is not running while its first records arrive");
        refused_stats_read(ZqRegCaptureBase);
        refused_stats_read(ZqRegCaptureBase + 16'h0010 + 16'h000C);
        refused_stats_read(ZqRegHistBase + 16'(4 * $urandom_range(4095, 0)));
        refused_stats_write(ZqRegHistSelect, 32'(other_channel) | (32'd1 << 8), 1'b1);
        refused_stats_write(ZqRegHistOffset, 32'h0123_0456, 1'b1);
        refused_stats_write(ZqRegHistShift, 32'h0000_0203, 1'b1);
        expect_stats_reg(ZqRegHistSelect, hist_select);
        expect_stats_reg(ZqRegHistOffset, hist_offset);
        expect_stats_reg(ZqRegHistShift, hist_shift);
        refused_stats_write(ZqRegMomentSelect, 32'(other_channel) | (32'd2 << 8), 1'b1);
        refused_stats_write(ZqRegMomentSelect, 32'(other_channel) | (32'd3 << 8), 1'b0);
        expect_stats_reg(ZqRegMomentSelect, moment_select);
        expect_snapshot(snapshot, "after refused MOMENT_SELECT writes");
        refused_write(ZqRegTimeout, 32'h0, 1'b0);
        expect_model_reg(ZqRegTimeout);
        refused_write(ZqRegMapBase + 16'(4 * collide_check),
                      map_word(ZqRoleCheck, (collide_check + 1) % 24, 200), 1'b1);
        expect_model_reg(ZqRegMapBase + 16'(4 * collide_check));
        read_status(data);
        if (data[1]) env_fail("test: STATUS shows the block drained while it is enabled");
        expect_refused("CNT_REFUSED after refusals while records flow", refusals);
      end
    join
    drain_all();
    env_capture_wait_full();
    env_capture_read_all();

    // a histogram clear running while records flow, then a moments clear
    env_stats_ctrl(1'b1, 1'b0, 1'b1);
    env_enable(1);
    fork
      rounds_of_traffic(round, 20);
      begin
        wait_records(16);
        refused_stats_write(ZqRegStatsCtrl, 32'h5, 1'b1);
        refused_stats_write(ZqRegStatsCtrl, 32'h6, 1'b1);
        expect_stats_reg(ZqRegStatsCtrl, 32'h1);
        stats_read(ZqRegStatsStatus, data, resp);
        if (data[2:0] != 3'b110)
          env_fail($sformatf("test: STATS_STATUS 0x%08h after refused clears, expected 0x6", data));
      end
    join
    drain_all();
    saved_delay = u_axil.max_delay;
    u_axil.max_delay = 0;
    env_stats_ctrl(1'b1, 1'b1, 1'b0);
    refused_stats_write(ZqRegMomentSelect, 32'(other_channel) | (32'd3 << 8), 1'b0);
    refused_stats_write(ZqRegStatsCtrl, 32'h3, 1'b1);
    stats_read(ZqRegStatsStatus, data, resp);
    if (!data[0]) env_fail("test: the moments clear ended before the refusals that need it running");
    u_axil.max_delay = saved_delay;
    expect_stats_reg(ZqRegMomentSelect, moment_select);
    expect_refused("CNT_REFUSED after refused clears", refusals);
    env_stats_wait_clears();
    env_stats_compare();

    // the map and the settings still in force for a last run
    env_stats_ctrl(1'b0);
    env_enable(1);
    rounds_of_traffic(round, 12);
    drain_all();
    env_stats_compare();
    expect_placed();
    expect_equal("feedback records", longint'(all_records()), longint'(planned_records));
    expect_refused("CNT_REFUSED at the end", refusals);
  endtask
