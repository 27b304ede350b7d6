// Unit testbench of the parameter swap in the ADC build, with LATE triggers flooding one feedline.
module tb_zq_swap_adc;

  import zq_pkg::*;

  localparam int unsigned Feedlines = ZqFeedlines;
  localparam int unsigned WindowCycles = 60;  // reset D 4 and B 60
  localparam int unsigned RoundSpacing = 80;
  localparam int unsigned FloodCycles = 400;
  localparam int unsigned SwapBound = 1240;  // the specification's bound, from the round condition
  localparam int unsigned DrainCycles = 3000;
  localparam int unsigned OutShift = 10;  // I of about 938 from samples of 1000
  localparam logic [31:0] MapCheck0 = 32'h8000_0000;
  localparam int unsigned CntLate = 16'h0044;
  localparam int unsigned CntOverrun = 16'h0054;

  // DUT
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  zq_axil_req_t axil_req = '0;
  zq_axil_rsp_t axil_rsp;
  zq_adc_word_t [Feedlines-1:0] adc = '0;
  logic [Feedlines-1:0] trig_valid = '0;
  zq_trigger_t [Feedlines-1:0] trig = '0;
  logic [Feedlines-1:0] trig_ready;
  zq_axis_req_t det_req;
  zq_axis_rsp_t det_rsp = '{tready: 1'b1};
  zq_feedback_t [Feedlines-1:0] fb;

  zq_adc_top dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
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

  always #1 clk_i = ~clk_i;

  int errors = 0;
  int checks = 0;

  function automatic void fail(string message);
    errors++;
    $error("tb_zq_swap_adc: %s", message);
  endfunction

  `include "tb_zq_swap_axil.svh"

  // Tap 0 of every tone of feedline 0 is 1, the kernel is one tap long, and the output shift
  // is OutShift, in the shadow bank.
  task automatic write_kernel();
    for (int t = 0; t < ZqTones; t++) begin
      reg_write(ZqRegKernelSelect, 32'(t) << 8);
      reg_write(ZqRegKernelData, 32'd1);
      reg_write(ZqRegOutShiftBase + 16'(4 * t), 32'(OutShift));
    end
  endtask

  // TRIGGERS
  int sent = 0;
  int flood_round = -1;

  function automatic zq_trigger_t make_trigger(int round);
    zq_trigger_t tr;
    tr = '0;
    tr.tone_mask = 8'h01;
    tr.round = zq_round_t'(round);
    return tr;
  endfunction

  task automatic send_trigger(int round);
    @(negedge clk_i);
    trig_valid[0] = 1'b1;
    trig[0] = make_trigger(round);
    do @(posedge clk_i); while (!trig_ready[0]);
    @(negedge clk_i);
    trig_valid[0] = 1'b0;
  endtask

  always @(negedge clk_i) begin
    if (flood_round >= 0) begin
      trig_valid[0] = 1'b1;
      trig[0] = make_trigger(flood_round);
    end
  end

  always @(posedge clk_i) begin
    if (trig_valid[0] && trig_ready[0]) sent++;
  end

  // FEEDBACK
  // Records of the flooded round: swap-late ones are LATE erasures that report the old bank,
  // classified ones carry the LLR of the bank they report, and OVERRUN ones are erasures.
  int watch_round = -1;
  logic old_bank;
  int records = 0;
  int swap_late_seen = 0;
  int new_seen = 0;
  int overrun_seen = 0;

  // Bank 1 holds state 0 at +1000 and bank 0 at -1000, and every point is at about +938.
  function automatic logic signed [7:0] bank_llr(logic bank);
    return bank ? 8'sd127 : -8'sd127;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && fb[0].valid && watch_round >= 0 && fb[0].round == 16'(watch_round)) begin
      checks++;
      records++;
      if (fb[0].status == ZqStOverrun) begin
        overrun_seen++;
        if (!fb[0].erasure) fail($sformatf("OVERRUN record without its erasure flag"));
      end else if (fb[0].status != ZqStLate) begin
        fail($sformatf("round %0d record with status %0d", fb[0].round, fb[0].status));
      end else if (fb[0].erasure) begin
        swap_late_seen++;
        if (fb[0].bank != old_bank || fb[0].llr != '0 || fb[0].hard || fb[0].leak) begin
          fail($sformatf("swap-late record: bank %0d llr %0d hard %0d leak %0d", fb[0].bank,
                         fb[0].llr, fb[0].hard, fb[0].leak));
        end
      end else begin
        if (fb[0].bank != old_bank) new_seen++;
        if ($signed(fb[0].llr) != bank_llr(fb[0].bank)) begin
          fail($sformatf("round %0d: LLR %0d with bank %0d", fb[0].round, $signed(fb[0].llr),
                         fb[0].bank));
        end
      end
    end
  end

  initial begin
    logic [31:0] status, late_before, late_after, overrun_before, overrun_after;
    int sent_before;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (8) @(negedge clk_i);
    adc[0] = {ZqWordLanes{ZqAdcW'(1000)}};

    // Bank 1 gets state 0 at +1000, bank 0 the mirror image, and both the same kernel.
    reg_write(ZqRegMapBase, MapCheck0);
    write_kernel();
    write_shadow(1000);
    reg_write(ZqRegSwap, 32'd1);
    wait_not_pending(16, "swap with no round opened");
    write_kernel();
    write_shadow(-1000);
    reg_write(ZqRegRoundStart, 32'd100);
    reg_write(ZqRegCtrl, 32'd3);
    reg_read(ZqRegStatus, status);
    old_bank = status[3];

    // Rounds 100 to 109 complete one by one, then triggers of round 100 arrive on every cycle
    // that the feedline takes one, and a swap is requested in the middle of the flood.
    for (int r = 100; r <= 109; r++) begin
      send_trigger(r);
      repeat (RoundSpacing) @(negedge clk_i);
    end
    repeat (RoundSpacing) @(negedge clk_i);
    reg_read(CntLate, late_before);
    reg_read(CntOverrun, overrun_before);
    sent_before = sent;
    watch_round = 100;
    flood_round = 100;
    repeat (FloodCycles) @(negedge clk_i);
    reg_write(ZqRegSwap, 32'd1);
    wait_not_pending(SwapBound, "LATE triggers on every cycle");
    reg_read(ZqRegStatus, status);
    if (status[3] == old_bank) fail("active bank unchanged");
    repeat (FloodCycles) @(negedge clk_i);
    flood_round = -1;
    trig_valid[0] = 1'b0;
    repeat (DrainCycles) @(negedge clk_i);
    watch_round = -1;

    reg_read(CntLate, late_after);
    reg_read(CntOverrun, overrun_after);
    if (records != sent - sent_before) begin
      fail($sformatf("%0d records for %0d triggers", records, sent - sent_before));
    end
    if (late_after - late_before + overrun_after - overrun_before != 32'(records)) begin
      fail($sformatf("CNT_LATE %0d and CNT_OVERRUN %0d for %0d records", late_after - late_before,
                     overrun_after - overrun_before, records));
    end
    if (overrun_after - overrun_before != 32'(overrun_seen)) begin
      fail($sformatf("CNT_OVERRUN %0d for %0d OVERRUN records", overrun_after - overrun_before,
                     overrun_seen));
    end
    if (new_seen == 0) fail("no LATE record read the new bank after the swap");
    checks++;
    $display("tb_zq_swap_adc: %0d records, %0d swap-late, %0d OVERRUN, %0d with the new bank",
             records, swap_late_seen, overrun_seen, new_seen);

    $display("tb_zq_swap_adc: %0d passed, %0d failed", checks > errors ? checks - errors : 0,
             errors);
    if (errors != 0) $fatal(1, "tb_zq_swap_adc: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * 400_000);
    $fatal(1, "tb_zq_swap_adc: timeout");
  end

endmodule
