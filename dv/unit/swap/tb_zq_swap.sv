// Unit testbench of the parameter swap in the IQ build, with LATE records passing at the end.
module tb_zq_swap;

  import zq_pkg::*;

  localparam int unsigned FlushCycles = 64;
  localparam int unsigned FloodCycles = 600;
  localparam int unsigned SwapDoneCycles = 16;  // write response to a quiet STATUS read
  localparam int unsigned SwapLateMax = 2;  // swap-late records of one flood, by the one-cycle bound
  localparam logic [31:0] MapCheck0 = 32'h8000_0000;  // enabled, check index 0, qubit 0
  localparam int unsigned CntLate = 16'h0044;

  // DUT
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  zq_axil_req_t axil_req = '0;
  zq_axil_rsp_t axil_rsp;
  zq_axis_req_t iq_req = '0;
  zq_axis_rsp_t iq_rsp;
  zq_axis_req_t det_req;
  zq_axis_rsp_t det_rsp = '{tready: 1'b1};
  zq_feedback_t fb;

  zq_iq_top dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_req_i    (axil_req),
      .s_axil_rsp_o    (axil_rsp),
      .s_axis_iq_req_i (iq_req),
      .s_axis_iq_rsp_o (iq_rsp),
      .m_axis_det_req_o(det_req),
      .m_axis_det_rsp_i(det_rsp),
      .fb_o            (fb)
  );

  always #1 clk_i = ~clk_i;

  int errors = 0;
  int checks = 0;

  function automatic void fail(string message);
    errors++;
    $error("tb_zq_swap: %s", message);
  endfunction

  `include "tb_zq_swap_axil.svh"

  // INPUT POINTS
  // Points of channel 0 at I = 1000, every step cycles while flooding
  int flood_round = -1;
  int flood_step = 1;
  int sent = 0;

  task automatic send_point(int round);
    @(negedge clk_i);
    iq_req.tvalid = 1'b1;
    iq_req.tdata = {5'd0, 2'd0, 1'b0, 16'(round), 8'd0, 16'sd0, 16'sd1000};
    do @(posedge clk_i); while (!iq_rsp.tready);
    @(negedge clk_i);
    iq_req.tvalid = 1'b0;
  endtask

  int flood_phase = 0;

  always @(negedge clk_i) begin
    if (flood_round >= 0) begin
      iq_req.tvalid = flood_phase == 0;
      iq_req.tdata  = {5'd0, 2'd0, 1'b0, 16'(flood_round), 8'd0, 16'sd0, 16'sd1000};
      flood_phase   = (flood_phase + 1) % flood_step;
    end
  end

  always @(posedge clk_i) begin
    if (iq_req.tvalid && iq_rsp.tready) sent++;
  end

  // FEEDBACK
  // Every record of a round below R_swap that reads a bank reads the old one while the swap is
  // pending, and a swap-late record reads none. Once one of them reads the new bank the swap
  // is complete, so every later one reads the new bank too.
  int watch_below = -1;  // records of rounds below this one are checked
  logic old_bank;
  int late_seen = 0;
  int swap_late_seen = 0;
  bit new_seen = 1'b0;

  // Bank 1 holds state 0 at +1000 and bank 0 at -1000, and every point is at +1000.
  function automatic logic signed [7:0] bank_llr(logic bank);
    return bank ? 8'sd127 : -8'sd127;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && fb.valid && watch_below >= 0 && $signed(16'(fb.round - 16'(watch_below))) < 0)
    begin
      checks++;
      if (fb.status != ZqStLate) begin
        fail($sformatf("round %0d record with status %0d, expected LATE", fb.round, fb.status));
      end
      late_seen++;
      if (fb.erasure) begin
        swap_late_seen++;
        if (fb.bank != old_bank || fb.llr != '0 || fb.hard || fb.leak || new_seen) begin
          fail($sformatf("swap-late record of round %0d: bank %0d llr %0d hard %0d leak %0d%s",
                         fb.round, fb.bank, fb.llr, fb.hard, fb.leak,
                         new_seen ? ", after a record that read the new bank" : ""));
        end
      end else if (fb.bank == old_bank) begin
        if (new_seen || swap_late_seen != 0) begin
          fail($sformatf("round %0d read the old bank after the round condition held", fb.round));
        end
        if ($signed(fb.llr) != bank_llr(old_bank)) begin
          fail($sformatf("round %0d: LLR %0d with the old bank", fb.round, $signed(fb.llr)));
        end
      end else begin
        new_seen = 1'b1;
        if ($signed(fb.llr) != bank_llr(!old_bank)) begin
          fail($sformatf("round %0d: LLR %0d with the new bank", fb.round, $signed(fb.llr)));
        end
      end
    end
  end

  // SCENARIOS
  // Rounds first to last complete one by one (one check channel), then a swap is requested
  // and LATE points of round `late` arrive every `step` cycles for FloodCycles cycles.
  task automatic late_flood(string name, int first, int last, int late, int step);
    logic [31:0] status, count_before, count_after;
    int sent_before;
    reg_read(ZqRegStatus, status);
    old_bank = status[3];
    for (int r = first; r <= last; r++) send_point(r);
    repeat (FlushCycles) @(negedge clk_i);
    reg_read(CntLate, count_before);
    sent_before = sent;
    late_seen = 0;
    swap_late_seen = 0;
    new_seen = 1'b0;
    watch_below = last + 1;
    flood_step = step;
    flood_round = late;
    repeat (FloodCycles / 4) @(negedge clk_i);
    reg_write(ZqRegSwap, 32'd1);
    repeat (SwapDoneCycles) @(negedge clk_i);
    wait_not_pending(0, name);
    reg_read(ZqRegStatus, status);
    if (status[3] == old_bank) fail($sformatf("%s: active bank unchanged", name));
    repeat (FloodCycles) @(negedge clk_i);
    flood_round = -1;
    iq_req.tvalid = 1'b0;
    repeat (FlushCycles) @(negedge clk_i);
    watch_below = -1;
    reg_read(CntLate, count_after);
    if (late_seen != sent - sent_before) begin
      fail($sformatf("%s: %0d LATE records for %0d points", name, late_seen, sent - sent_before));
    end
    if (count_after - count_before != 32'(sent - sent_before)) begin
      fail($sformatf("%s: CNT_LATE counted %0d for %0d points", name, count_after - count_before,
                     sent - sent_before));
    end
    if (swap_late_seen > SwapLateMax) begin
      fail($sformatf("%s: %0d swap-late records, at most %0d expected", name, swap_late_seen,
                     SwapLateMax));
    end
    if (!new_seen) fail($sformatf("%s: no LATE record read the new bank after the swap", name));
    checks++;
    $display("tb_zq_swap: %s, %0d LATE records, %0d swap-late", name, late_seen, swap_late_seen);
  endtask

  initial begin
    logic [31:0] status;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (8) @(negedge clk_i);

    // Bank 1 gets state 0 at +1000, the swap with no round opened completes at once, and bank 0
    // then gets the mirror image, so the sign of an LLR names the bank that gave it.
    reg_write(ZqRegMapBase, MapCheck0);
    write_shadow(1000);
    reg_write(ZqRegSwap, 32'd1);
    wait_not_pending(SwapDoneCycles, "swap with no round opened");
    reg_read(ZqRegStatus, status);
    if (status[3] != 1'b1) fail("first swap did not make bank 1 active");
    write_shadow(-1000);
    reg_write(ZqRegRoundStart, 32'd100);
    reg_write(ZqRegCtrl, 32'd3);

    late_flood("LATE points every second cycle", 100, 109, 100, 2);
    late_flood("LATE points every cycle", 110, 119, 105, 1);
    late_flood("LATE points every third cycle", 120, 129, 127, 3);

    // A swap requested with no round opened since a restart, while LATE points pass
    reg_write(ZqRegCtrl, 32'd0);
    repeat (FlushCycles) @(negedge clk_i);
    reg_write(ZqRegRoundStart, 32'd500);
    reg_write(ZqRegCtrl, 32'd3);
    late_flood("no round opened, LATE points every cycle", 500, 499, 400, 1);

    $display("tb_zq_swap: %0d passed, %0d failed", checks > errors ? checks - errors : 0, errors);
    if (errors != 0) $fatal(1, "tb_zq_swap: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * 400_000);
    $fatal(1, "tb_zq_swap: timeout");
  end

endmodule
