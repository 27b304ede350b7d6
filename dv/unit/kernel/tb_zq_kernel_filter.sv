// Unit testbench of the kernel filter against the kernel sum computed in the testbench.
module tb_zq_kernel_filter;

  import zq_pkg::*;

  localparam int Banks = 2;
  localparam int Taps = 2 ** ZqTapAddrW;
  localparam int Lead = ZqMixerLatency + ZqIntegratorLatency;
  localparam int Latency = ZqFeLatency - ZqSampleIngressLatency - Lead;
  localparam int DelayW = 32;
  localparam int Epochs = 24;
  localparam int WindowsPerEpoch = 12;
  localparam int FwChecksPerEpoch = 40;
  localparam int ResultTimeout = 20000;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  zq_word_ctrl_t ctrl = '0;
  logic box_valid = 1'b0;
  zq_boxcar_t box = '0;
  logic [Banks-1:0][ZqKernelLenW-1:0] kernel_len = '0;
  logic [Banks-1:0][ZqTones-1:0][ZqOutShiftW-1:0] out_shift = '0;
  logic fw_req = 1'b0;
  logic fw_we = 1'b0;
  logic fw_bank = 1'b0;
  logic [ZqTapAddrW-1:0] fw_tap = '0;
  logic [ZqToneW-1:0] fw_tone = '0;
  zq_tap_t fw_wdata = '0;
  logic fw_done;
  zq_tap_t fw_rdata;
  logic res_valid;
  zq_window_result_t res;

  always #1 clk = !clk;

  zq_kernel_filter dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl),
      .box_valid_i (box_valid),
      .box_i       (box),
      .kernel_len_i(kernel_len),
      .out_shift_i (out_shift),
      .fw_req_i    (fw_req),
      .fw_we_i     (fw_we),
      .fw_bank_i   (fw_bank),
      .fw_tap_i    (fw_tap),
      .fw_tone_i   (fw_tone),
      .fw_wdata_i  (fw_wdata),
      .fw_done_o   (fw_done),
      .fw_rdata_o  (fw_rdata),
      .res_valid_o (res_valid),
      .res_o       (res)
  );

  // MODEL
  // Taps as firmware wrote them, and the exact kernel sum of each window in 64-bit integers.
  int tap_i_model[Banks][Taps][ZqTones];
  int tap_q_model[Banks][Taps][ZqTones];
  longint acc_re[ZqTones], acc_im[ZqTones];
  zq_window_result_t expected[$];
  longint expected_cycle[$];
  longint cycle = 0;
  int errors = 0;
  int windows = 0;
  int zero_gaps = 0;
  int long_windows = 0;
  int bank_changes = 0;
  int saturated = 0;
  int fw_reads = 0;
  int fw_writes = 0;

  function automatic zq_sample_t scale(longint a, int shift);
    longint r, v;
    r = (shift > 0) ? (longint'(1) <<< (shift - 1)) : 0;
    v = (a + r) >>> shift;
    if (v > 32767) return 16'sh7fff;
    if (v < -32768) return 16'sh8000;
    return zq_sample_t'(v);
  endfunction

  function automatic int random_s(int width);
    int unsigned pick;
    pick = $urandom_range(0, 9);
    if (pick == 0) return -(1 <<< (width - 1));
    if (pick == 1) return (1 <<< (width - 1)) - 1;
    if (pick == 2) return $urandom_range(0, 64) - 32;
    return int'($urandom) >>> (32 - width);
  endfunction

  // STIMULUS DELAY LINE
  // The boxcar sum follows its close on ctrl_i by Lead cycles, as the mixer and integrator do.
  logic delay_valid[DelayW];
  zq_boxcar_t delay_box[DelayW];

  initial foreach (delay_valid[n]) delay_valid[n] = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // One cycle of the stream: drive ctrl_i and, Lead cycles later, the sum.
  task automatic step(logic close, zq_boxcar_t next_box);
    @(negedge clk);
    ctrl = '0;
    ctrl.close = close;
    ctrl.boxcar = next_box.boxcar;
    ctrl.last = next_box.last;
    ctrl.bank = next_box.bank;
    delay_valid[(cycle+Lead)%DelayW] = close;
    delay_box[(cycle+Lead)%DelayW] = next_box;
    box_valid = delay_valid[cycle%DelayW];
    box = delay_box[cycle%DelayW];
    delay_valid[cycle%DelayW] = 1'b0;
  endtask

  task automatic idle(int cycles);
    for (int n = 0; n < cycles; n++) step(1'b0, '0);
  endtask

  // One window of boxcars, closes spaced by 1 (D = 4) or more cycles.
  logic prev_bank = 1'b0;
  bit   prev_valid = 0;

  task automatic window(logic bank, int boxcars, int spacing, int sum_w);
    zq_boxcar_t next_box;
    zq_box_t [ZqTones-1:0] sums;
    int k_len;
    zq_window_result_t want;
    k_len = int'(kernel_len[bank]);
    foreach (acc_re[t]) begin
      acc_re[t] = 0;
      acc_im[t] = 0;
    end
    if (prev_valid && prev_bank != bank) bank_changes++;
    prev_bank  = bank;
    prev_valid = 1;
    for (int k = 0; k < boxcars; k++) begin
      int j;
      j = (k < k_len - 1) ? k : k_len - 1;
      next_box = '0;
      next_box.boxcar = ZqBoxcarsW'(k);
      next_box.last = (k == boxcars - 1);
      next_box.bank = bank;
      for (int t = 0; t < ZqTones; t++) begin
        int bi, bq;
        bi = random_s(sum_w);
        bq = random_s(sum_w);
        sums[t].i = ZqBoxW'(bi);
        sums[t].q = ZqBoxW'(bq);
        acc_re[t] += longint'(bi) * tap_i_model[bank][j][t] - longint'(bq) * tap_q_model[bank][j][t];
        acc_im[t] += longint'(bi) * tap_q_model[bank][j][t] + longint'(bq) * tap_i_model[bank][j][t];
      end
      next_box.sum = sums;
      step(1'b1, next_box);
      if (k != boxcars - 1) idle(spacing - 1);
    end
    want.bank = bank;
    for (int t = 0; t < ZqTones; t++) begin
      int s;
      s = int'(out_shift[bank][t]);
      want.tone[t].i = scale(acc_re[t], s);
      want.tone[t].q = scale(acc_im[t], s);
      if (want.tone[t].i inside {16'sh7fff, 16'sh8000}) saturated++;
    end
    expected.push_back(want);
    if (boxcars > Taps) long_windows++;
    expected_cycle.push_back(cycle + Lead + Latency);
    windows++;
  endtask

  // RESULT CHECK
  always @(posedge clk) begin
    if (rst_n && res_valid) begin
      if (expected.size() == 0) begin
        $error("result at cycle %0d without a window", cycle);
        errors++;
      end else begin
        zq_window_result_t want;
        longint due;
        want = expected.pop_front();
        due  = expected_cycle.pop_front();
        if (due != cycle) begin
          $error("result at cycle %0d, expected at %0d", cycle, due);
          errors++;
        end
        if (res !== want) begin
          $error("window %0d bank %0d: result %h, expected %h", windows - expected.size() - 1,
                 want.bank, res, want);
          errors++;
        end
      end
    end
  end

  // FIRMWARE
  task automatic fw_access(logic bank, logic write, int tap, int tone, int wi, int wq);
    int wait_cycles;
    @(negedge clk);
    fw_req = 1'b1;
    fw_we = write;
    fw_bank = bank;
    fw_tap = ZqTapAddrW'(tap);
    fw_tone = ZqToneW'(tone);
    fw_wdata.i = ZqTapW'(wi);
    fw_wdata.q = ZqTapW'(wq);
    @(negedge clk);
    fw_req = 1'b0;
    fw_wdata = 'x;
    wait_cycles = 1;
    while (!fw_done) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (wait_cycles > 4) begin
      $error("firmware access done after %0d cycles", wait_cycles);
      errors++;
    end
    if (write) begin
      tap_i_model[bank][tap][tone] = wi;
      tap_q_model[bank][tap][tone] = wq;
      fw_writes++;
    end else begin
      if (fw_rdata.i !== ZqTapW'(tap_i_model[bank][tap][tone]) ||
          fw_rdata.q !== ZqTapW'(tap_q_model[bank][tap][tone])) begin
        $error("firmware read of bank %0d tap %0d tone %0d: %h, expected %h %h", bank, tap, tone,
               fw_rdata, ZqTapW'(tap_q_model[bank][tap][tone]),
               ZqTapW'(tap_i_model[bank][tap][tone]));
        errors++;
      end
      fw_reads++;
    end
  endtask

  task automatic fw_random(logic bank, int count);
    for (int n = 0; n < count; n++) begin
      int tap, tone;
      tap  = $urandom_range(0, Taps - 1);
      tone = $urandom_range(0, ZqTones - 1);
      if ($urandom_range(0, 1) == 0) begin
        fw_access(bank, 1'b1, tap, tone, random_s(ZqTapW), random_s(ZqTapW));
      end else begin
        fw_access(bank, 1'b0, tap, tone, 0, 0);
      end
    end
  endtask

  // SETTINGS OF A BANK
  task automatic settings(logic bank);
    int pick;
    pick = $urandom_range(0, 3);
    kernel_len[bank] = ZqKernelLenW'((pick == 0) ? 1 : (pick == 1) ? Taps : $urandom_range(1, 40));
    for (int t = 0; t < ZqTones; t++) begin
      out_shift[bank][t] = ZqOutShiftW'(($urandom_range(0, 1) == 0) ?
                                        $urandom_range(0, ZqOutShiftMax) : $urandom_range(24, 34));
    end
  endtask

  // WINDOW STREAM
  // Windows follow each other with no gap or a short one. Boxcar counts pass the kernel length
  // now and then, so that the last tap repeats.
  task automatic stream(int count, int bank_mode);
    for (int n = 0; n < count; n++) begin
      logic bank;
      int boxcars, spacing, gap, pick, sum_w;
      bank = (bank_mode < 2) ? 1'(bank_mode) : 1'($urandom_range(0, 1));
      pick = $urandom_range(0, 15);
      boxcars = (pick == 0) ? $urandom_range(1000, 1200) : (pick < 3) ? $urandom_range(250, 300) :
          $urandom_range(1, 48);
      // A window as long as the longest legal one holds smaller sums, so that A still fits s48.
      sum_w = (pick == 0) ? 16 : ZqBoxW;
      spacing = ($urandom_range(0, 1) == 0) ? 1 : $urandom_range(1, 16);
      gap = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 20);
      if (gap == 0 && windows > 0) zero_gaps++;
      window(bank, boxcars, spacing, sum_w);
      idle(gap);
    end
  endtask

  // The firmware process runs beside a stream of windows of the other bank.
  task automatic stream_with_fw(logic bank);
    fork
      stream(WindowsPerEpoch, int'(bank));
      fw_random(!bank, FwChecksPerEpoch);
    join
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    idle(Lead + Latency + 2);
    while (expected.size() != 0 && waited < ResultTimeout) begin
      idle(1);
      waited++;
    end
  endtask

  initial begin
    // The taps of both banks start from a known value through the firmware port, which also
    // checks that a write leaves the other tones of its word alone.
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int b = 0; b < Banks; b++) begin
      for (int j = 0; j < Taps; j++) begin
        for (int t = 0; t < ZqTones; t++) begin
          fw_access(1'(b), 1'b1, j, t, random_s(ZqTapW), random_s(ZqTapW));
        end
      end
    end
    for (int n = 0; n < 200; n++) begin
      fw_access(1'($urandom_range(0, 1)), 1'b0, $urandom_range(0, Taps - 1), $urandom_range(
                0, ZqTones - 1), 0, 0);
    end
    for (int e = 0; e < Epochs; e++) begin
      logic bank;
      bank = 1'($urandom_range(0, 1));
      settings(!bank);
      if (e % 2 == 0) begin
        settings(bank);
        stream(WindowsPerEpoch, 2);
      end else begin
        stream_with_fw(bank);
      end
      drain();
    end

    // Reset in mid-window discards it.
    kernel_len[0] = 9'd4;
    fork
      window(1'b0, 30, 1, ZqBoxW);
      begin
        idle(10);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    expected.delete();
    expected_cycle.delete();
    delay_valid = '{default: 1'b0};
    ctrl = '0;
    box_valid = 1'b0;
    idle(3);
    rst_n = 1'b1;
    stream(4, 2);
    drain();

    if (expected.size() != 0) begin
      $error("%0d windows without a result", expected.size());
      errors++;
    end
    if (zero_gaps == 0 || bank_changes == 0 || saturated == 0 || long_windows == 0) begin
      $error(
          "stream did not reach every case: %0d zero gaps, %0d bank changes, %0d saturated, %0d long",
          zero_gaps, bank_changes, saturated, long_windows);
      errors++;
    end
    $display(
        "tb_zq_kernel_filter: %0d windows, %0d with zero gap, %0d bank changes, %0d past %0d boxcars",
        windows, zero_gaps, bank_changes, long_windows, Taps);
    $display("tb_zq_kernel_filter: %0d saturated outputs, %0d firmware writes, %0d reads",
             saturated, fw_writes, fw_reads);
    if (errors != 0) $fatal(1, "tb_zq_kernel_filter: FAIL");
    $display("tb_zq_kernel_filter: PASS");
    $finish;
  end

endmodule
