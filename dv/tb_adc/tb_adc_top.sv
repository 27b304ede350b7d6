// Top-level testbench of the ADC build, checked against the C block model.
module tb_adc;
  import zq_pkg::*;
  import tb_adc_pkg::*;
  import tb_sink_pkg::*;

  // CLOCK, RESET AND CYCLE COUNT
  logic clk = 1'b0;
  logic rst_n = 1'b1;  // falls at time 0, see the initial block
  longint unsigned edges = 0;  // rising edges with rst_n high since the last reset
  logic [63:0] cycle;  // the specification's cycle of the coming edge
  bit cycle_valid;
  longint unsigned total_cycles = 0;
  longint unsigned max_cycles = 5_000_000;
  string test_name;

  always #1 clk = !clk;

  // Cycle 0 is the third rising edge with rst_n high.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges <= 0;
    else edges <= edges + 1;
  end

  assign cycle = 64'(edges) - 64'd2;
  assign cycle_valid = rst_n && edges >= 2;

  // DUT
  zq_axil_req_t axil_req;
  zq_axil_rsp_t axil_rsp;
  zq_adc_word_t [ZqFeedlines-1:0] adc;
  logic [ZqFeedlines-1:0] trig_valid;
  zq_trigger_t [ZqFeedlines-1:0] trig;
  logic [ZqFeedlines-1:0] trig_ready;
  zq_axis_req_t det_req;
  zq_axis_rsp_t det_rsp;
  zq_feedback_t [ZqFeedlines-1:0] fb;

  zq_adc_top dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .s_axil_req_i    (axil_req),
    .s_axil_rsp_o    (axil_rsp),
    .adc_i           (adc),
    .trig_valid_i    (trig_valid),
    .trig_i          (trig),
    .trig_ready_o    (trig_ready),
    .m_axis_det_req_o(det_req),
    .m_axis_det_rsp_i(det_rsp),
    .fb_o            (fb)
  );

  // AGENTS
  tb_axil_master u_axil (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .cycle_i(cycle),
    .req_o  (axil_req),
    .rsp_i  (axil_rsp)
  );

  tb_axis_sink u_sink (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (det_req),
    .rsp_o (det_rsp)
  );

  // CHECKER STATE
  int unsigned errors = 0;
  bit model_on = 0;  // the model follows the block: set by env_reset
  bit may_accept = 0;  // a CTRL write setting ENABLE has been issued
  int ctrl_busy = 0;  // CTRL or SWAP writes under way, which may lower trig_ready_o
  longint unsigned ready_held_off = 0;  // cycles with trig_ready_o low though the rules give room

  function automatic void env_fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic void model_errors(input int count, input string where);
    if (count == 0) return;
    errors += count;
    $error("[%0d] %s: %s%s", cycle, where, zqma_last_error(),
           count > 1 ? $sformatf(" (and %0d more)", count - 1) : "");
  endfunction

  // TRIGGER AND SAMPLE DRIVERS
  // At the falling edge before cycle c the model is stepped to c, the
  // triggers that the coming edge accepts are given to it (trig_ready_o does
  // not depend on trig_valid_i), and then the words of cycle c are drawn.
  env_pending_t trig_queue[ZqFeedlines][$];
  int flood_left[ZqFeedlines];
  zq_trigger_t flood_trig[ZqFeedlines];
  bit fill_on[ZqFeedlines];  // offer fill_trig in every cycle with no queued trigger due
  zq_trigger_t fill_trig[ZqFeedlines];

  initial begin
    adc = '0;
    trig_valid = '0;
    trig = '0;
    foreach (flood_left[f]) flood_left[f] = 0;
    foreach (fill_on[f]) fill_on[f] = 0;
  end

  always @(negedge clk) begin
    int x[4];
    longint unsigned c;
    if (!cycle_valid || !model_on) begin
      trig_valid <= '0;
      adc <= '0;
    end else begin
      c = cycle;
      zqma_step(c);
      for (int f = 0; f < ZqFeedlines; f++) begin
        bit offer;
        bit flooding;
        bit due;
        zq_trigger_t offered;
        check_ready(f, c);
        flooding = flood_left[f] > 0;
        due = !flooding && trig_queue[f].size() != 0 && trig_queue[f][0].at <= c;
        offer = flooding || due || fill_on[f];
        offered = flooding ? flood_trig[f] : (due ? trig_queue[f][0].trig : fill_trig[f]);
        if (flooding) flood_left[f]--;
        trig_valid[f] = offer;
        trig[f] = offer ? offered : zq_trigger_t'($urandom);
        if (offer && trig_ready[f]) begin
          on_accept(f, c, offered);
          if (due) void'(trig_queue[f].pop_front());
        end
        zqma_sample_word(f, c, x);
        for (int l = 0; l < ZqWordLanes; l++) adc[f][l] = ZqAdcW'(x[l]);
      end
    end
  end

  // MONITORS
  // The tests' own monitors are called from here rather than from processes of their own,
  // because every added process moves the random streams of the test sequence.
  always @(posedge clk) begin
    total_cycles++;
    if (total_cycles > max_cycles) $fatal(1, "watchdog: test %s still running after %0d cycles",
                                          test_name, total_cycles);
    if (cycle_valid && model_on) begin
      for (int f = 0; f < ZqFeedlines; f++) on_feedback(f, cycle, fb[f]);
      stats_on_merge(cycle);
      model_errors(zqs_tick(cycle) == 0 ? 0 : 1, $sformatf("statistics: %s", zqs_last_error()));
      if (det_req.tvalid && det_rsp.tready) begin
        on_beat(cycle, det_req.tdata, det_req.tlast);
        if (limits_watch) limits_on_beat(det_req.tdata, det_req.tlast);
      end
      for (int f = 0; f < ZqFeedlines; f++)
        if (trig_valid[f] && trig_ready[f] && !may_accept)
          env_fail($sformatf("trigger accepted on feedline %0d while the block is not enabled", f));
      if (ready_log_on) ready_seen[cycle] = trig_ready;
    end
  end

  // ASSERTIONS
  logic reset_held = 1'b0;  // low in the first cycle of the first reset too
  always @(posedge clk) reset_held <= !rst_n;

  for (genvar f = 0; f < ZqFeedlines; f++) begin : g_fb_checks
    a_fb_quiet_in_reset : assert property (@(posedge clk) !rst_n && reset_held |-> !fb[f].valid)
    else env_fail($sformatf("fb_o[%0d] valid in reset", f));
    a_fb_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(fb[f].valid) && (!fb[f].valid || !$isunknown(fb[f])))
    else env_fail($sformatf("fb_o[%0d] unknown", f));
    a_ready_quiet_in_reset : assert property (@(posedge clk) !rst_n && reset_held |->
      !trig_ready[f])
    else env_fail($sformatf("trig_ready_o[%0d] high in reset", f));
    a_ready_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(trig_ready[f]))
    else env_fail($sformatf("trig_ready_o[%0d] unknown", f));
    a_ready_low_at_cycle0 : assert property (@(posedge clk) rst_n && edges == 2 |-> !trig_ready[f])
    else env_fail($sformatf("trig_ready_o[%0d] high at cycle 0", f));
  end

  // ENVIRONMENT AND TESTS
  `include "tb_adc_env.svh"
  `include "tb_adc_model_tests.svh"
  `include "tb_adc_tests.svh"

  initial begin
    longint unsigned limit;
    // The reset falls at time 0 rather than starting low, so that the
    // asynchronous resets see an edge.
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME given");
    if ($value$plusargs("max_cycles=%d", limit)) max_cycles = limit;
    if ($test$plusargs("old_rules")) zqma_set_old_rules(1);
    zqma_set_verbose(1);
    $display("test %s", test_name);
    run_test(test_name);
    env_finish();
    $finish;
  end

endmodule
