// Unit testbench of the kernel tap store: reset asserted inside the write of a firmware access.
module tb_zq_kernel_reset;

  import zq_pkg::*;

  localparam int Banks = 2;
  localparam int Taps = 2 ** ZqTapAddrW;
  localparam realtime HalfPeriod = 0.833;  // ns, 600 MHz
  localparam realtime Period = 2 * HalfPeriod;
  localparam int DoneMax = 4;  // cycles from the request to fw_done_o
  localparam int DoneWait = 8;

  // Reset points: cycles before the write cycle, and time after that cycle's rising edge. The
  // last two are 40 and 10 ps before the edge that ends the write.
  localparam int PointCount = 8;
  localparam int PointCycle[PointCount] = '{2, 1, 0, 0, 0, 0, 0, 0};
  localparam realtime PointTime[PointCount] = '{
      HalfPeriod,
      HalfPeriod,
      0.020,
      0.400,
      HalfPeriod,
      1.250,
      Period - 0.040,
      Period - 0.010
  };
  localparam int Rounds = 3;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fw_req = 1'b0;
  logic fw_we = 1'b0;
  logic fw_bank = 1'b0;
  logic [ZqTapAddrW-1:0] fw_tap = '0;
  logic [ZqToneW-1:0] fw_tone = '0;
  zq_tap_t fw_wdata = '0;
  logic fw_done;
  zq_tap_t fw_rdata;
  logic tap_valid;
  zq_kernel_word_t tap;

  always #(HalfPeriod) clk = !clk;

  zq_kernel_taps dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ctrl_i      ('0),
      .kernel_len_i({2{9'd1}}),
      .tap_valid_o (tap_valid),
      .tap_o       (tap),
      .fw_req_i    (fw_req),
      .fw_we_i     (fw_we),
      .fw_bank_i   (fw_bank),
      .fw_tap_i    (fw_tap),
      .fw_tone_i   (fw_tone),
      .fw_wdata_i  (fw_wdata),
      .fw_done_o   (fw_done),
      .fw_rdata_o  (fw_rdata)
  );

  // MODEL AND CHECKS
  zq_tap_t taps_model[Banks][Taps][ZqTones];
  int errors = 0;
  int kept_old = 0;
  int took_new = 0;
  int dones_owed = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 40) $error("%s", what);
  endfunction

  // One fw_done_o per request that reset did not cut
  always @(posedge clk) begin
    if (!rst_n) begin
      dones_owed = 0;
    end else begin
      if (fw_done === 1'b1) begin
        if (dones_owed == 0) fail($sformatf("fw_done_o at %0t without a request", $realtime));
        else dones_owed--;
      end
      if (fw_req === 1'b1) dones_owed++;
    end
  end

  // FIRMWARE ACCESS
  // The request is driven at the falling edge, and t0 is the rising edge that takes it.
  task automatic request(logic bank, logic write, int tap_index, int tone, zq_tap_t wdata,
                         output realtime t0);
    @(negedge clk);
    fw_req = 1'b1;
    fw_we = write;
    fw_bank = bank;
    fw_tap = ZqTapAddrW'(tap_index);
    fw_tone = ZqToneW'(tone);
    fw_wdata = wdata;
    @(posedge clk);
    t0 = $realtime;
    @(negedge clk);
    fw_req   = 1'b0;
    fw_wdata = 'x;
  endtask

  // Edges from t0 to the one that starts the cycle of fw_done_o, which is also the cycle in
  // which the SRAM writes. The task returns after that cycle, when a new request may follow.
  task automatic wait_done(output int edges);
    edges = 0;
    do begin
      @(posedge clk);
      edges++;
      #0.001;
    end while (fw_done !== 1'b1 && edges < DoneWait);
    if (fw_done !== 1'b1) fail($sformatf("no fw_done_o %0d cycles after a request", DoneWait));
    else if (edges + 1 > DoneMax)
      fail($sformatf("fw_done_o %0d cycles after a request", edges + 1));
    @(posedge clk);
  endtask

  task automatic fw_access(logic bank, logic write, int tap_index, int tone, zq_tap_t wdata,
                           output zq_tap_t rdata);
    realtime t0;
    int edges;
    request(bank, write, tap_index, tone, wdata, t0);
    wait_done(edges);
    rdata = fw_rdata;
  endtask

  task automatic write_tap(logic bank, int tap_index, int tone, zq_tap_t wdata);
    zq_tap_t ignored;
    fw_access(bank, 1'b1, tap_index, tone, wdata, ignored);
    taps_model[bank][tap_index][tone] = wdata;
  endtask

  task automatic check_tap(logic bank, int tap_index, int tone);
    zq_tap_t seen;
    fw_access(bank, 1'b0, tap_index, tone, '0, seen);
    if (seen !== taps_model[bank][tap_index][tone]) begin
      fail($sformatf(
           "bank %0d tap %0d tone %0d: %h, expected %h",
           bank,
           tap_index,
           tone,
           seen,
           taps_model[bank][tap_index][tone]
           ));
    end
  endtask

  task automatic check_all();
    for (int b = 0; b < Banks; b++) begin
      for (int j = 0; j < Taps; j++) begin
        for (int t = 0; t < ZqTones; t++) check_tap(1'(b), j, t);
      end
    end
  endtask

  // CUT WRITE
  // A write of one tap whose access is cut by reset at the given point. The tap must then hold
  // its old or its new value, and the other tones of its word their own.
  task automatic cut_write(int write_edge, int point);
    logic bank;
    int tap_index, tone;
    zq_tap_t old_value, new_value, seen;
    realtime t0, cut_time;
    bank = 1'($urandom_range(0, 1));
    tap_index = $urandom_range(0, Taps - 1);
    tone = $urandom_range(0, ZqTones - 1);
    old_value = taps_model[bank][tap_index][tone];
    new_value = zq_tap_t'($urandom);
    if (new_value == old_value) new_value = ~old_value;

    request(bank, 1'b1, tap_index, tone, new_value, t0);
    cut_time = t0 + (write_edge - PointCycle[point]) * Period + PointTime[point];
    // A cut at the falling edge that follows the request has no delay.
    /* verilator lint_off ZERODLY */
    #(cut_time - $realtime);
    /* verilator lint_on ZERODLY */
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    fw_access(bank, 1'b0, tap_index, tone, '0, seen);
    if (seen === new_value) begin
      took_new++;
      taps_model[bank][tap_index][tone] = new_value;
    end else if (seen === old_value) begin
      kept_old++;
    end else begin
      fail($sformatf(
           "reset %0d cycles before the write, %.3f ns in: tap %h, neither old %h nor new %h",
           PointCycle[point],
           PointTime[point],
           seen,
           old_value,
           new_value
           ));
      taps_model[bank][tap_index][tone] = seen;
    end
    for (int t = 0; t < ZqTones; t++) begin
      if (t != tone) check_tap(bank, tap_index, t);
    end
  endtask

  initial begin
    int write_edge;
    realtime t0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int b = 0; b < Banks; b++) begin
      for (int j = 0; j < Taps; j++) begin
        for (int t = 0; t < ZqTones; t++) write_tap(1'(b), j, t, zq_tap_t'($urandom));
      end
    end

    request(1'b0, 1'b1, 0, 0, taps_model[0][0][0], t0);
    wait_done(write_edge);
    $display("tb_zq_kernel_reset: fw_done_o %0d cycles after the request", write_edge + 1);

    for (int r = 0; r < Rounds; r++) begin
      for (int p = 0; p < PointCount; p++) cut_write(write_edge, p);
    end
    check_all();

    $display("tb_zq_kernel_reset: %0d cut writes, %0d kept the old tap, %0d took the new one",
             Rounds * PointCount, kept_old, took_new);
    if (errors != 0) $fatal(1, "tb_zq_kernel_reset: FAIL, %0d errors", errors);
    $display("tb_zq_kernel_reset: PASS");
    $finish;
  end

endmodule
