// Lint waivers for this testbench file: several modules per file (DECLFILENAME), models
// updated with blocking assignments in clocked processes (BLKSEQ), random delays (ZERODLY),
// and the DUT's assertions read the testbench reset in disable iff (SYNCASYNCNET).
/* verilator lint_off DECLFILENAME */
/* verilator lint_off BLKSEQ */
/* verilator lint_off ZERODLY */
/* verilator lint_off SYNCASYNCNET */

module tb_zq_fifo_harness #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
    parameter int unsigned Cycles = 20000,
    parameter string Name = "fifo"
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned DataW = $bits(T);
  localparam int unsigned CntW = $clog2(Depth + 1);

  logic rst_n;
  logic clear;
  logic in_valid;
  logic in_ready;
  T in_data;
  logic out_valid;
  logic out_ready;
  T out_data;
  logic [CntW-1:0] count;

  zq_fifo #(
      .T    (T),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (clear),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  T model[$];
  int errors;
  int n_full, n_empty, n_pop_full, n_push_pop, n_clear, n_reset, n_push, n_pop;
  int stream_cycles, stream_pops;
  bit streaming;
  int unsigned p_valid, p_ready, p_clear;

  function automatic T rand_data();
    logic [DataW-1:0] raw;
    raw = '0;
    for (int unsigned i = 0; i < DataW; i += 32) begin
      raw = (raw << 32) | DataW'($urandom());
    end
    return T'(raw);
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("%s: %s", Name, msg);
  endtask

  // Check outputs and update the model at each rising edge (inputs change at falling edges).
  always @(posedge clk_i) begin
    if (rst_n === 1'b1) begin
      bit push, pop;
      if (count !== CntW'(model.size())) begin
        fail($sformatf("count_o %0d, model holds %0d", count, model.size()));
      end
      if (in_ready !== (model.size() < Depth)) begin
        fail($sformatf("in_ready_o %b with %0d of %0d held", in_ready, model.size(), Depth));
      end
      if (out_valid !== (model.size() > 0)) begin
        fail($sformatf("out_valid_o %b with %0d held", out_valid, model.size()));
      end
      if (out_valid === 1'b1 && model.size() > 0 && out_data !== model[0]) begin
        fail($sformatf("out_data_o %h, expected %h", out_data, model[0]));
      end
      push = (in_valid === 1'b1) && (in_ready === 1'b1);
      pop  = (out_valid === 1'b1) && (out_ready === 1'b1);
      if (model.size() == Depth) n_full++;
      if (model.size() == 0) n_empty++;
      if (pop && model.size() == Depth) n_pop_full++;
      if (push && pop) n_push_pop++;
      if (push) n_push++;
      if (pop) n_pop++;
      if (streaming) begin
        stream_cycles++;
        if (pop) stream_pops++;
      end
      if (pop && model.size() > 0) void'(model.pop_front());
      if (clear === 1'b1) begin
        n_clear++;
        model.delete();
      end else if (push) begin
        model.push_back(in_data);
      end
    end
  end

  task automatic drive_cycle();
    @(negedge clk_i);
    in_valid  = ($urandom_range(99) < p_valid);
    out_ready = ($urandom_range(99) < p_ready);
    clear     = ($urandom_range(999) < p_clear);
    in_data   = rand_data();
  endtask

  task automatic mid_traffic_reset();
    // Assert asynchronously between edges, check at once, release after a few cycles.
    @(negedge clk_i);
    #1;
    rst_n = 1'b0;
    n_reset++;
    model.delete();
    #1;
    if (count !== '0 || out_valid !== 1'b0 || in_ready !== 1'b1) begin
      fail($sformatf("reset not applied at once: count %0d out_valid %b in_ready %b", count,
                     out_valid, in_ready));
    end
    repeat ($urandom_range(3, 1)) drive_cycle();
    @(negedge clk_i);
    rst_n = 1'b1;
  endtask

  initial begin
    errors = 0;
    done_o = 1'b0;
    streaming = 1'b0;
    {n_full, n_empty, n_pop_full, n_push_pop, n_clear, n_reset, n_push, n_pop} = '0;
    {stream_cycles, stream_pops} = '0;
    rst_n = 1'b0;
    clear = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = rand_data();
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
    for (int unsigned phase = 0; phase * 500 < Cycles; phase++) begin
      unique case (phase % 6)
        0: begin  // fill up
          p_valid = 90;
          p_ready = 15;
          p_clear = 0;
        end
        1: begin  // drain
          p_valid = 15;
          p_ready = 90;
          p_clear = 0;
        end
        2: begin  // balanced, with clears
          p_valid = 50;
          p_ready = 50;
          p_clear = 20;
        end
        3: begin  // full, then steady streaming
          p_valid = 100;
          p_ready = 0;
          p_clear = 0;
          repeat (Depth + 4) drive_cycle();
          p_ready = 100;
          repeat (Depth + 4) drive_cycle();
          streaming = 1'b1;
        end
        4: begin  // near full with random ready
          p_valid = 95;
          p_ready = 60;
          p_clear = 2;
        end
        default: begin  // random everything
          p_valid = $urandom_range(100);
          p_ready = $urandom_range(100);
          p_clear = $urandom_range(10);
        end
      endcase
      repeat (250) drive_cycle();
      @(negedge clk_i);
      streaming = 1'b0;
      if (phase % 3 == 1) mid_traffic_reset();
      repeat (250) drive_cycle();
    end
    in_valid  = 1'b0;
    out_ready = 1'b1;
    clear     = 1'b0;
    repeat (Depth + 4) @(negedge clk_i);
    if (model.size() != 0) fail($sformatf("%0d entries left after draining", model.size()));
    if (n_full == 0) fail("never full");
    if (n_empty == 0) fail("never empty");
    if (n_pop_full == 0) fail("never popped while full");
    // Depth 1 never pushes and pops together: in_ready_o = !full.
    if (Depth > 1 && n_push_pop == 0) fail("never pushed and popped in one cycle");
    if (n_clear == 0) fail("never cleared");
    if (n_reset == 0) fail("never reset in traffic");
    // Depth 1 cannot stream: in_ready_o = !full admits a push only after the pop.
    if (Depth > 1 && stream_pops + 1 < stream_cycles) begin
      fail($sformatf("streaming: %0d pops in %0d cycles", stream_pops, stream_cycles));
    end
    $display("%s: T %0d bits, Depth %0d: %0d pushes, %0d pops, %0d cycles full, %0d pops when full, %0d push+pop, %0d clears, %0d resets, streaming %0d/%0d, %0d errors",
             Name, DataW, Depth, n_push, n_pop, n_full, n_pop_full, n_push_pop, n_clear, n_reset,
             stream_pops, stream_cycles, errors);
    done_o = 1'b1;
  end

  assign errors_o = errors;

endmodule

module tb_zq_fifo #(
    parameter bit Standalone = 1'b1
) (
    output logic done_o,
    output int   errors_o
);

  typedef struct packed {
    logic [3:0]  tag;
    logic [59:0] payload;
  } word_t;

  localparam int unsigned N = 6;

  logic clk;
  logic [N-1:0] done;
  int errors[N];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Flops: the default, the smallest, a depth that is not a power of two.
  tb_zq_fifo_harness #(
      .T(logic [7:0]),
      .Depth(4),
      .Name("fifo_8x4")
  ) u_h0 (
      .clk_i(clk),
      .done_o(done[0]),
      .errors_o(errors[0])
  );
  tb_zq_fifo_harness #(
      .T(logic [7:0]),
      .Depth(1),
      .Name("fifo_8x1")
  ) u_h1 (
      .clk_i(clk),
      .done_o(done[1]),
      .errors_o(errors[1])
  );
  tb_zq_fifo_harness #(
      .T(logic [12:0]),
      .Depth(5),
      .Name("fifo_13x5")
  ) u_h2 (
      .clk_i(clk),
      .done_o(done[2]),
      .errors_o(errors[2])
  );
  // RAM: 128 x 64-bit struct (RAM 126 x 64 on one fakeregfile_128x64).
  tb_zq_fifo_harness #(
      .T(word_t),
      .Depth(128),
      .Name("fifo_struct64x128")
  ) u_h3 (
      .clk_i(clk),
      .done_o(done[3]),
      .errors_o(errors[3])
  );
  // RAM: 300 x 16 (RAM 298 x 16 on three fakeregfile_128x64 banks).
  tb_zq_fifo_harness #(
      .T(logic [15:0]),
      .Depth(300),
      .Cycles(30000),
      .Name("fifo_16x300")
  ) u_h4 (
      .clk_i(clk),
      .done_o(done[4]),
      .errors_o(errors[4])
  );
  // RAM of flops: 6 x 1024 (RAM 4 x 1024 = 4096 bits stays in flops).
  tb_zq_fifo_harness #(
      .T(logic [1023:0]),
      .Depth(6),
      .Name("fifo_1024x6")
  ) u_h5 (
      .clk_i(clk),
      .done_o(done[5]),
      .errors_o(errors[5])
  );

  // Storage mapping: a configuration that maps otherwise fails to elaborate (missing g_flop,
  // g_ram or g_macro) or counts an error here.
  int map_errors;

  initial begin
    map_errors = 0;
    // RAM 126 x 64 on one fakeregfile_128x64.
    if (u_h3.u_dut.g_ram.u_ram.g_macro.NumBanks != 1) map_errors++;
    // RAM 298 x 16 on three fakeregfile_128x64 banks.
    if (u_h4.u_dut.g_ram.u_ram.g_macro.NumBanks != 3) map_errors++;
    // RAM 4 x 1024 in flops.
    if ($bits(u_h5.u_dut.g_ram.u_ram.g_flop.rdata_q) != 1024) map_errors++;
    // Flop storage.
    if ($bits(u_h0.u_dut.g_flop.wptr_q) != 2) map_errors++;
    if (map_errors != 0) $error("tb_zq_fifo: %0d storage mapping errors", map_errors);
  end

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    wait (&done);
    foreach (errors[i]) errors_o += errors[i];
    errors_o += map_errors;
    done_o = 1'b1;
    if (Standalone) begin
      if (errors_o != 0) begin
        $fatal(1, "tb_zq_fifo: FAILED, %0d errors", errors_o);
      end
      $display("tb_zq_fifo: PASSED");
      $display("%0d passed, 0 failed", N);
      $finish;
    end
  end

endmodule
