// DUT, output counters and drain wait of the assembler testbenches of both builds, which set Cfg
// and WaitLimit before the include.

  // DUT
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic res_valid_i = 1'b0;
  zq_result_t res_i = '0;
  logic close_valid_i = 1'b0;
  zq_close_t close_i = '0;
  logic [Positions-1:0] close_mask_i = '0;
  logic [ZqCountW-1:0] check_count_i = '0;
  logic [ZqCountW-1:0] data_count_i = '0;
  logic [ZqDepthW-1:0] depth_i = ZqDepthW'(16);
  zq_round_t round_start_i = '0;
  logic restart_i = 1'b0;
  zq_axis_req_t m_axis_det_req_o;
  zq_axis_rsp_t m_axis_det_rsp_i = '0;
  zq_round_t emit_round_o;
  logic busy_o;
  zq_counter_inc_t counter_inc_o;

  zq_detector_assembler #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .res_valid_i     (res_valid_i),
      .res_i           (res_i),
      .close_valid_i   (close_valid_i),
      .close_i         (close_i),
      .close_mask_i    (close_mask_i),
      .check_count_i   (check_count_i),
      .data_count_i    (data_count_i),
      .depth_i         (depth_i),
      .round_start_i   (round_start_i),
      .restart_i       (restart_i),
      .m_axis_det_req_o(m_axis_det_req_o),
      .m_axis_det_rsp_i(m_axis_det_rsp_i),
      .emit_round_o    (emit_round_o),
      .busy_o          (busy_o),
      .counter_inc_o   (counter_inc_o)
  );

  always #1 clk_i = ~clk_i;

  int tready_mode = 0;  // 0 always, 1 random, 3 never
  int tready_pct = 100;

  // Counts the frame counters and checks that the assembler moves no other counter.
  function automatic void count_outputs();
    dut_frames += counter_inc_o[ZqCntFrames];
    dut_gaps += counter_inc_o[ZqCntGapFrames];
    dut_dropped += counter_inc_o[ZqCntDroppedRounds];
    dut_discards += counter_inc_o[ZqCntDiscarded];
    for (int i = 0; i < ZqCounters; i++) begin
      if (!(i inside {ZqCntFrames, ZqCntGapFrames, ZqCntDroppedRounds, ZqCntDiscarded}) &&
          counter_inc_o[i] != 0) begin
        fail($sformatf("counter %0d incremented by the assembler", i));
      end
    end
  endfunction

  task automatic compare_counters(string name);
    if (dut_frames != seen_frames || dut_gaps != seen_gaps || dut_dropped != seen_dropped ||
        dut_discards != want_discards) begin
      fail($sformatf(
           "%s: counters frames %0d/%0d gaps %0d/%0d dropped %0d/%0d discarded %0d/%0d",
           name,
           dut_frames,
           seen_frames,
           dut_gaps,
           seen_gaps,
           dut_dropped,
           seen_dropped,
           dut_discards,
           want_discards
           ));
    end
    checks++;
  endtask

  task automatic wait_output_empty();
    int quiet = 0;
    int n = 0;
    tready_mode = 0;
    while (quiet < 8) begin
      @(posedge clk_i);
      quiet = (busy_o || m_axis_det_req_o.tvalid) ? 0 : quiet + 1;
      if (++n > WaitLimit) begin
        fail("output never drained");
        return;
      end
    end
  endtask
