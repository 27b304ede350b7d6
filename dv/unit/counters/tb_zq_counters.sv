// Unit testbench of the counter bank against a counter model in the testbench.
module tb_zq_counters;

  import zq_pkg::*;

  localparam int Counters = ZqCounters;
  localparam int SelectW = $clog2(Counters);
  localparam int RandomCycles = 20000;
  localparam int WrapCycles = 65540;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  zq_counter_inc_t inc = '0;
  logic [SelectW-1:0] rd_index = '0;
  logic [31:0] rd_data;

  always #1 clk = !clk;

  zq_counters dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .clear_i   (clear),
      .inc_i     (inc),
      .rd_index_i(rd_index),
      .rd_data_o (rd_data)
  );

  // MODEL
  // Inputs change on the falling edge. At each rising edge the model takes
  // the read from the counts before the edge, then applies the clear or the
  // increments, so a read beside an increment expects the old count.
  logic [31:0] count[Counters];
  logic [31:0] read_expected;
  bit read_known = 0;
  int read_index;
  int errors = 0;
  int checks = 0;
  int reads_beside_inc = 0;
  int clears_beside_inc = 0;
  int clears_idle = 0;
  int multi_inc_cycles = 0;
  int wraps = 0;

  function automatic void model_reset();
    foreach (count[c]) count[c] = '0;
    read_known = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      read_expected = count[rd_index];
      read_index = int'(rd_index);
      read_known = 1;
      if (inc[rd_index] != 0) reads_beside_inc++;
      if (clear) begin
        if (inc != '0) clears_beside_inc++;
        else clears_idle++;
        foreach (count[c]) count[c] = '0;
      end else begin
        foreach (count[c]) begin
          if ({1'b0, count[c]} + 33'(inc[c]) >= 33'h1_0000_0000) wraps++;
          count[c] = count[c] + 32'(inc[c]);
        end
      end
      if ($countones(inc_nonzero()) > 1) multi_inc_cycles++;
    end
  end

  function automatic logic [Counters-1:0] inc_nonzero();
    logic [Counters-1:0] mask;
    foreach (inc[c]) mask[c] = inc[c] != 0;
    return mask;
  endfunction

  // READ CHECK
  always @(negedge clk) begin
    if (rst_n && read_known) begin
      checks++;
      if (rd_data !== read_expected) begin
        errors++;
        $error("counter %0d reads 0x%08h, expected 0x%08h", read_index, rd_data, read_expected);
      end
    end
  end

  // STIMULUS
  task automatic step(input int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic logic [15:0] random_amount();
    int pick = $urandom_range(7, 0);
    case (pick)
      0, 1, 2: return 16'd0;
      3: return 16'd1;
      4: return 16'hffff;
      default: return 16'($urandom);
    endcase
  endfunction

  task automatic read_all();
    inc   = '0;
    clear = 1'b0;
    for (int c = 0; c < Counters; c++) begin
      rd_index = SelectW'(c);
      step();
    end
  endtask

  // Reset is asserted with increments still applied and released on a
  // falling edge.
  task automatic reset_dut();
    rst_n = 1'b0;
    inc   = '0;
    clear = 1'b0;
    step(3);
    rst_n = 1'b1;
    step();
  endtask

  // Idle clear after reset, then after counting with no increment beside it.
  task automatic test_clear_idle();
    read_all();
    clear = 1'b1;
    step();
    clear = 1'b0;
    read_all();
    foreach (inc[c]) inc[c] = 16'(c + 1);
    step(5);
    inc = '0;
    read_all();
    clear = 1'b1;
    rd_index = SelectW'($urandom_range(Counters - 1, 0));
    step();
    clear = 1'b0;
    foreach (inc[c]) inc[c] = 16'd7;
    step();
    inc = '0;
    read_all();
  endtask

  // The same counter is read in every cycle it is incremented.
  task automatic test_read_beside_inc();
    for (int c = 0; c < Counters; c++) begin
      rd_index = SelectW'(c);
      for (int k = 0; k < 6; k++) begin
        inc = '0;
        inc[c] = (k % 2 == 0) ? 16'(k + 1) : 16'hffff;
        step();
      end
      inc = '0;
      step();
    end
  endtask

  // A clear with increments on one, several and all counters; the cycles
  // around it count.
  task automatic test_clear_beside_inc();
    for (int trial = 0; trial < 48; trial++) begin
      foreach (inc[c]) inc[c] = random_amount();
      rd_index = SelectW'($urandom_range(Counters - 1, 0));
      step($urandom_range(4, 1));
      inc = '0;
      case (trial % 3)
        0: inc[$urandom_range(Counters-1, 0)] = 16'($urandom_range(65535, 1));
        1: for (int k = 0; k < 4; k++) inc[$urandom_range(Counters-1, 0)] = 16'd1;
        default: foreach (inc[c]) inc[c] = 16'($urandom_range(65535, 1));
      endcase
      clear = 1'b1;
      step();
      clear = 1'b0;
      foreach (inc[c]) inc[c] = random_amount();
      step();
      read_all();
    end
  endtask

  // Every counter at once with distinct amounts.
  task automatic test_multi_inc();
    for (int k = 0; k < 200; k++) begin
      foreach (inc[c]) inc[c] = 16'($urandom_range(65535, 1));
      rd_index = SelectW'(k % Counters);
      step();
    end
    read_all();
  endtask

  task automatic test_random();
    for (int k = 0; k < RandomCycles; k++) begin
      foreach (inc[c]) inc[c] = random_amount();
      clear = $urandom_range(199, 0) == 0;
      rd_index = SelectW'($urandom_range(Counters - 1, 0));
      step();
    end
    clear = 1'b0;
    read_all();
  endtask

  // Full increments for more than 2^32 / 65535 cycles wrap every counter.
  task automatic test_wrap();
    clear = 1'b1;
    step();
    clear = 1'b0;
    for (int k = 0; k < WrapCycles; k++) begin
      foreach (inc[c]) inc[c] = 16'hffff;
      rd_index = SelectW'($urandom_range(Counters - 1, 0));
      step();
    end
    read_all();
  endtask

  task automatic test_reset_mid_count();
    foreach (inc[c]) inc[c] = 16'($urandom_range(65535, 1));
    step(10);
    reset_dut();
    read_all();
  endtask

  // SEQUENCE
  initial begin
    model_reset();
    step(2);
    rst_n = 1'b1;
    step();

    test_clear_idle();
    test_read_beside_inc();
    test_clear_beside_inc();
    test_multi_inc();
    test_random();
    test_wrap();
    test_reset_mid_count();
    test_clear_idle();

    $display(
        "tb_zq_counters: %0d reads beside an increment, %0d clears beside increments, %0d idle clears",
        reads_beside_inc, clears_beside_inc, clears_idle);
    $display("tb_zq_counters: %0d cycles incrementing several counters, %0d wraps",
             multi_inc_cycles, wraps);
    if (reads_beside_inc < 100 || clears_beside_inc < 48 || clears_idle < 2 || wraps < Counters) begin
      errors++;
      $error("a case was not reached");
    end
    $display("tb_zq_counters: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_zq_counters: FAIL");
    $display("tb_zq_counters: PASS");
    $finish;
  end

  // READ DATA KNOWN
  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rd_data))
  else begin
    errors++;
    $error("unknown read data");
  end

endmodule
