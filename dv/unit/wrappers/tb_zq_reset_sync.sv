// Lint waivers for this testbench file: several modules per file (DECLFILENAME), models
// updated with blocking assignments in clocked processes (BLKSEQ), random delays (ZERODLY),
// and the DUT's assertions read the testbench reset in disable iff (SYNCASYNCNET).
/* verilator lint_off DECLFILENAME */
/* verilator lint_off BLKSEQ */
/* verilator lint_off ZERODLY */
/* verilator lint_off SYNCASYNCNET */

module tb_zq_reset_sync #(
    parameter bit Standalone = 1'b1
) (
    output logic done_o,
    output int   errors_o
);

  logic clk;
  logic clk_en;
  logic rst_n;
  logic rst_sync_n;
  int errors;

  zq_reset_sync u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  initial begin
    clk = 1'b0;
    forever begin
      #5;
      if (clk_en) clk = ~clk;
    end
  end

  task automatic fail(input string msg);
    errors++;
    $error("reset_sync: %s", msg);
  endtask

  initial begin
    errors = 0;
    done_o = 1'b0;
    errors_o = 0;
    clk_en = 1'b1;
    rst_n = 1'b0;
    #1;
    if (rst_sync_n !== 1'b0) fail("rst_no not low while rst_ni is low");
    for (int trial = 0; trial < 50; trial++) begin
      repeat ($urandom_range(3, 1)) @(posedge clk);
      #($urandom_range(9, 1));
      rst_n = 1'b1;
      // Released on the second rising edge after rst_ni rises.
      @(posedge clk);
      #1;
      if (rst_sync_n !== 1'b0) fail("rst_no released after one edge");
      @(posedge clk);
      #1;
      if (rst_sync_n !== 1'b1) fail("rst_no not released after two edges");
      repeat ($urandom_range(4, 0)) @(posedge clk);
      #($urandom_range(4, 1));
      if (trial % 5 == 0) clk_en = 1'b0;
      rst_n = 1'b0;
      #1;
      if (rst_sync_n !== 1'b0) fail("rst_no not asserted asynchronously");
      #20;
      if (rst_sync_n !== 1'b0) fail("rst_no not held low");
      clk_en = 1'b1;
    end
    $display("reset_sync: 50 release/assert trials, %0d errors", errors);
    errors_o = errors;
    done_o = 1'b1;
    if (Standalone) begin
      if (errors != 0) $fatal(1, "tb_zq_reset_sync: FAILED, %0d errors", errors);
      $display("tb_zq_reset_sync: PASSED");
      $display("1 passed, 0 failed");
      $finish;
    end
  end

endmodule
