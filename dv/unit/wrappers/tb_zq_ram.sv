// Lint waivers for this testbench file: several modules per file (DECLFILENAME), models
// updated with blocking assignments in clocked processes (BLKSEQ), random delays (ZERODLY),
// and the DUT's assertions read the testbench reset in disable iff (SYNCASYNCNET).
/* verilator lint_off DECLFILENAME */
/* verilator lint_off BLKSEQ */
/* verilator lint_off ZERODLY */
/* verilator lint_off SYNCASYNCNET */

module tb_zq_ram_1p_harness #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 128,
    parameter int unsigned Cycles = 20000,
    parameter string Name = "ram_1p"
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned Aw = $clog2(Depth);
  localparam int unsigned HotN = 24;

  logic req;
  logic we;
  logic [Aw-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  zq_ram_1p #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  logic [Width-1:0] model[int unsigned];
  logic [Width-1:0] exp_data;
  bit exp_known;
  bit checking;
  int errors, n_reads, n_checked, n_writes, n_holds;
  int unsigned hot[HotN];

  function automatic logic [Width-1:0] rand_word();
    logic [Width-1:0] w;
    w = '0;
    for (int unsigned i = 0; i < Width; i += 32) w = (w << 32) | Width'($urandom());
    return w;
  endfunction

  function automatic logic [Aw-1:0] rand_addr();
    if ($urandom_range(9) < 8) return Aw'(hot[$urandom_range(HotN - 1)]);
    return Aw'($urandom_range(Depth - 1));
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("%s: %s", Name, msg);
  endtask

  always @(posedge clk_i) begin
    if (checking && exp_known) begin
      n_checked++;
      if (rdata !== exp_data) begin
        fail($sformatf("rdata_o %h, expected %h", rdata, exp_data));
      end
    end
    if (req === 1'b1 && we === 1'b0) begin
      n_reads++;
      checking  = 1'b1;
      exp_known = model.exists(32'(addr));
      if (exp_known) exp_data = model[32'(addr)];
    end else if (checking) begin
      n_holds++;
    end
    if (req === 1'b1 && we === 1'b1) begin
      n_writes++;
      model[32'(addr)] = wdata;
    end
  end

  initial begin
    errors = 0;
    {n_reads, n_checked, n_writes, n_holds} = '0;
    checking = 1'b0;
    exp_known = 1'b0;
    done_o = 1'b0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    for (int unsigned i = 0; i < HotN; i++) hot[i] = $urandom_range(Depth - 1);
    // The pins change just after the rising edge, as flops would drive them, because a macro
    // model takes a change of its write pins later in the cycle as a corrupted write.
    for (int unsigned cyc = 0; cyc < Cycles; cyc++) begin
      @(posedge clk_i);
      if (cyc % 2000 == 1999) begin
        for (int unsigned i = 0; i < HotN; i++) hot[i] = $urandom_range(Depth - 1);
      end
      req   <= ($urandom_range(9) < 7);
      we    <= ($urandom_range(9) < 5);
      addr  <= rand_addr();
      wdata <= rand_word();
    end
    @(posedge clk_i);
    req <= 1'b0;
    repeat (2) @(posedge clk_i);
    if (n_checked < int'(Cycles) / 10) fail($sformatf("only %0d reads checked", n_checked));
    $display("%s: %0d x %0d: %0d writes, %0d reads, %0d cycles of read data checked, %0d errors",
             Name, Depth, Width, n_writes, n_reads, n_checked, errors);
    done_o = 1'b1;
  end

  assign errors_o = errors;

endmodule

module tb_zq_ram_1r1w_harness #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    parameter int unsigned Cycles = 20000,
    parameter string Name = "ram_1r1w"
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned Aw = $clog2(Depth);
  localparam int unsigned HotN = 24;

  logic we;
  logic [Aw-1:0] waddr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] wmask;
  logic re;
  logic [Aw-1:0] raddr;
  logic [Width-1:0] rdata;

  zq_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i(wmask),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // Model word and which of its bits have been written.
  logic [Width-1:0] model[int unsigned];
  logic [Width-1:0] known[int unsigned];
  logic [Width-1:0] exp_data;
  logic [Width-1:0] exp_mask;
  bit checking;
  int errors, n_reads, n_checked, n_writes, n_collide, n_collide_checked;
  int unsigned hot[HotN];

  function automatic logic [Width-1:0] rand_word();
    logic [Width-1:0] w;
    w = '0;
    for (int unsigned i = 0; i < Width; i += 32) w = (w << 32) | Width'($urandom());
    return w;
  endfunction

  function automatic logic [Aw-1:0] rand_addr();
    if ($urandom_range(9) < 8) return Aw'(hot[$urandom_range(HotN - 1)]);
    return Aw'($urandom_range(Depth - 1));
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("%s: %s", Name, msg);
  endtask

  always @(posedge clk_i) begin
    if (checking) begin
      if (exp_mask != '0) n_checked++;
      if (((rdata ^ exp_data) & exp_mask) !== '0) begin
        fail($sformatf("rdata_o %h, expected %h in bits %h", rdata, exp_data, exp_mask));
      end
    end
    if (re === 1'b1) begin
      n_reads++;
      checking = 1'b1;
      if (known.exists(32'(raddr))) begin
        exp_data = model[32'(raddr)];
        exp_mask = known[32'(raddr)];
      end else begin
        exp_data = '0;
        exp_mask = '0;
      end
      if (we === 1'b1 && waddr == raddr) begin
        n_collide++;
        if ((exp_mask & wmask & (exp_data ^ wdata)) != '0) n_collide_checked++;
      end
    end
    if (we === 1'b1) begin
      n_writes++;
      if (!known.exists(32'(waddr))) begin
        known[32'(waddr)] = '0;
        model[32'(waddr)] = '0;
      end
      model[32'(waddr)] = (model[32'(waddr)] & ~wmask) | (wdata & wmask);
      known[32'(waddr)] = known[32'(waddr)] | wmask;
    end
  end

  initial begin
    errors = 0;
    {n_reads, n_checked, n_writes, n_collide, n_collide_checked} = '0;
    checking = 1'b0;
    exp_data = '0;
    exp_mask = '0;
    done_o = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    wmask = '0;
    for (int unsigned i = 0; i < HotN; i++) hot[i] = $urandom_range(Depth - 1);
    for (int unsigned cyc = 0; cyc < Cycles; cyc++) begin
      @(negedge clk_i);
      if (cyc % 2000 == 1999) begin
        for (int unsigned i = 0; i < HotN; i++) hot[i] = $urandom_range(Depth - 1);
      end
      we    = ($urandom_range(9) < 6);
      re    = ($urandom_range(9) < 6);
      waddr = rand_addr();
      raddr = ($urandom_range(3) == 0) ? waddr : rand_addr();
      wdata = rand_word();
      unique case ($urandom_range(3))
        0: wmask = '1;
        1: wmask = rand_word();
        2: wmask = rand_word() & rand_word();
        default: wmask = '0;
      endcase
    end
    @(negedge clk_i);
    we = 1'b0;
    re = 1'b0;
    repeat (2) @(negedge clk_i);
    if (n_checked < int'(Cycles) / 10) fail($sformatf("only %0d reads checked", n_checked));
    if (n_collide_checked < 10) begin
      fail($sformatf("only %0d same-address reads and writes that change checked bits",
                     n_collide_checked));
    end
    $display("%s: %0d x %0d: %0d writes, %0d reads, %0d cycles of read data checked, %0d same-address read+write (%0d telling old from new), %0d errors",
             Name, Depth, Width, n_writes, n_reads, n_checked, n_collide, n_collide_checked, errors);
    done_o = 1'b1;
  end

  assign errors_o = errors;

endmodule

module tb_zq_ram #(
    parameter bit Standalone = 1'b1
) (
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned N = 8;

  logic clk;
  logic rst_n;
  logic [N-1:0] done;
  int errors[N];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    #12 rst_n = 1'b1;
  end

  // zq_ram_1p: flops (32 x 32); one fakeram_256x128; 300 x 100 (banks and columns of
  // fakeram7_128x64, depth and width not multiples); 256 x 256 on fakeram7_256x256.
  tb_zq_ram_1p_harness #(
      .Depth(32),
      .Width(32),
      .Name ("ram_1p_32x32")
  ) u_p0 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[0]),
      .errors_o(errors[0])
  );
  tb_zq_ram_1p_harness #(
      .Depth(256),
      .Width(128),
      .Name ("ram_1p_256x128")
  ) u_p1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[1]),
      .errors_o(errors[1])
  );
  tb_zq_ram_1p_harness #(
      .Depth(300),
      .Width(100),
      .Name ("ram_1p_300x100")
  ) u_p2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[2]),
      .errors_o(errors[2])
  );
  tb_zq_ram_1p_harness #(
      .Depth(256),
      .Width(256),
      .Name ("ram_1p_256x256")
  ) u_p3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[3]),
      .errors_o(errors[3])
  );

  // zq_ram_1r1w: flops (64 x 64); 64 fakeregfile_128x64 in depth (8192 x 64); 4 side by side
  // (128 x 256); 200 x 30 (two banks, padded width).
  tb_zq_ram_1r1w_harness #(
      .Depth(64),
      .Width(64),
      .Name ("ram_1r1w_64x64")
  ) u_r0 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[4]),
      .errors_o(errors[4])
  );
  tb_zq_ram_1r1w_harness #(
      .Depth (8192),
      .Width (64),
      .Cycles(40000),
      .Name  ("ram_1r1w_8192x64")
  ) u_r1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[5]),
      .errors_o(errors[5])
  );
  tb_zq_ram_1r1w_harness #(
      .Depth(128),
      .Width(256),
      .Name ("ram_1r1w_128x256")
  ) u_r2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[6]),
      .errors_o(errors[6])
  );
  tb_zq_ram_1r1w_harness #(
      .Depth(200),
      .Width(30),
      .Name ("ram_1r1w_200x30")
  ) u_r3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .done_o(done[7]),
      .errors_o(errors[7])
  );

  // Mapping: which configurations are flops, and the macro grid of the others (MacroId is the
  // index in the wrapper's macro table). A configuration that maps otherwise fails to elaborate
  // (missing g_flop or g_macro) or counts an error here.
  int map_errors;

  task automatic check_map(input string name, input int got_id, input int got_banks,
                           input int got_cols, input int id, input int banks, input int cols);
    if (got_id != id || got_banks != banks || got_cols != cols) begin
      map_errors++;
      $error("%s: macro %0d in %0d x %0d tiles, expected macro %0d in %0d x %0d", name, got_id,
             got_banks, got_cols, id, banks, cols);
    end
  endtask

  initial begin
    map_errors = 0;
    // fakeram_256x128
    check_map("ram_1p_256x128", u_p1.u_dut.g_macro.MacroId, u_p1.u_dut.g_macro.NumBanks,
              u_p1.u_dut.g_macro.NumCols, 9, 1, 1);
    // fakeram7_128x64, 3 banks x 2 columns
    check_map("ram_1p_300x100", u_p2.u_dut.g_macro.MacroId, u_p2.u_dut.g_macro.NumBanks,
              u_p2.u_dut.g_macro.NumCols, 0, 3, 2);
    // fakeram7_256x256
    check_map("ram_1p_256x256", u_p3.u_dut.g_macro.MacroId, u_p3.u_dut.g_macro.NumBanks,
              u_p3.u_dut.g_macro.NumCols, 2, 1, 1);
    // fakeregfile_128x64: 64 in depth, 4 side by side, 2 banks
    check_map("ram_1r1w_8192x64", u_r1.u_dut.g_macro.MacroId, u_r1.u_dut.g_macro.NumBanks,
              u_r1.u_dut.g_macro.NumCols, 0, 64, 1);
    check_map("ram_1r1w_128x256", u_r2.u_dut.g_macro.MacroId, u_r2.u_dut.g_macro.NumBanks,
              u_r2.u_dut.g_macro.NumCols, 0, 1, 4);
    check_map("ram_1r1w_200x30", u_r3.u_dut.g_macro.MacroId, u_r3.u_dut.g_macro.NumBanks,
              u_r3.u_dut.g_macro.NumCols, 0, 2, 1);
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
        $fatal(1, "tb_zq_ram: FAILED, %0d errors", errors_o);
      end
      $display("tb_zq_ram: PASSED");
      $display("%0d passed, 0 failed", N);
      $finish;
    end
  end

endmodule
