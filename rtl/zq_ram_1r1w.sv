// One-read one-write RAM wrapper with a bit write mask.
module zq_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned Aw = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [   Aw-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i,
    input  logic             re_i,
    input  logic [   Aw-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  import zq_macro_pkg::*;

  // A read of the word being written in the same cycle returns the old data.
  localparam bit UseMacro = (Depth * Width) > ZqFlopMaxBits;

  if (Depth < 2) begin : g_bad_depth
    $error("zq_ram_1r1w: Depth must be at least 2");
  end

  if (!UseMacro) begin : g_flop

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;
    // Words as read; entries past Depth are zero so the read mux is 2^n wide.
    logic [Width-1:0] rd_words[2**Aw];

    for (genvar i = 0; i < 2 ** Aw; i++) begin : g_rd_word
      if (i < Depth) begin : g_word
        assign rd_words[i] = mem_q[i];
      end else begin : g_none
        assign rd_words[i] = '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        for (int unsigned i = 0; i < Width; i++) begin
          if (wmask_i[i]) begin
            mem_q[waddr_i][i] <= wdata_i[i];
          end
        end
      end
      if (re_i) begin
        rdata_q <= rd_words[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    localparam int unsigned MacroId = pick_macro(ZqMacroRegfile, Depth, Width);
    localparam int unsigned MacroWords = macro_words(ZqMacroRegfile, MacroId);
    localparam int unsigned MacroBits = macro_bits(ZqMacroRegfile, MacroId);
    localparam int unsigned MacroAw = $clog2(MacroWords);
    localparam int unsigned NumBanks = ceil_div(Depth, MacroWords);
    localparam int unsigned NumCols = ceil_div(Width, MacroBits);
    localparam int unsigned PadWidth = NumCols * MacroBits;
    localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1;

    logic [MacroAw-1:0] tile_waddr;
    logic [MacroAw-1:0] tile_raddr;
    logic [BankW-1:0] wbank;
    logic [BankW-1:0] rbank;
    logic [PadWidth-1:0] wdata_pad;
    logic [PadWidth-1:0] wmask_pad;
    // Read data of each bank; entries past NumBanks are zero so the bank mux is 2^n wide.
    logic [PadWidth-1:0] tile_rdata[2**BankW];
    logic rvalid_q;
    // Bits above Width are padding of the last column and are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PadWidth-1:0] rdata_mux;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [Width-1:0] hold_q;

    if (Aw >= MacroAw) begin : g_addr_cut
      assign tile_waddr = waddr_i[MacroAw-1:0];
      assign tile_raddr = raddr_i[MacroAw-1:0];
    end else begin : g_addr_pad
      assign tile_waddr = {{(MacroAw - Aw) {1'b0}}, waddr_i};
      assign tile_raddr = {{(MacroAw - Aw) {1'b0}}, raddr_i};
    end

    if (NumBanks > 1) begin : g_bank_sel
      assign wbank = waddr_i[Aw-1:MacroAw];
      assign rbank = raddr_i[Aw-1:MacroAw];
    end else begin : g_one_bank
      assign wbank = 1'b0;
      assign rbank = 1'b0;
    end

    if (PadWidth > Width) begin : g_pad
      assign wdata_pad = {{(PadWidth - Width) {1'b0}}, wdata_i};
      assign wmask_pad = {{(PadWidth - Width) {1'b0}}, wmask_i};
    end else begin : g_full
      assign wdata_pad = wdata_i;
      assign wmask_pad = wmask_i;
    end

    for (genvar b = NumBanks; b < 2 ** BankW; b++) begin : g_no_bank
      assign tile_rdata[b] = '0;
    end

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      logic bank_we;
      logic bank_re;
      assign bank_we = we_i & (wbank == BankW'(b));
      assign bank_re = re_i & (rbank == BankW'(b));

      for (genvar c = 0; c < NumCols; c++) begin : g_col
        logic t_wen;
        logic [MacroBits-1:0] t_wd;
        logic [MacroBits-1:0] t_wm;
        logic [MacroBits-1:0] t_rd;
        assign t_wd = wdata_pad[c*MacroBits+:MacroBits];
        assign t_wm = wmask_pad[c*MacroBits+:MacroBits];
        assign t_wen = bank_we & (|t_wm);
        assign tile_rdata[b][c*MacroBits+:MacroBits] = t_rd;

        if (MacroId == 0) begin : g_m
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (bank_re),
              .raddr_in (tile_raddr),
              .rdata_out(t_rd),
              .wen_in   (t_wen),
              .waddr_in (tile_waddr),
              .wdata_in (t_wd),
              .wmask_in (t_wm)
          );
        end else if (MacroId == 1) begin : g_m
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (bank_re),
              .raddr_in (tile_raddr),
              .rdata_out(t_rd),
              .wen_in   (t_wen),
              .waddr_in (tile_waddr),
              .wdata_in (t_wd),
              .wmask_in (t_wm)
          );
        end else begin : g_m
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (bank_re),
              .raddr_in (tile_raddr),
              .rdata_out(t_rd),
              .wen_in   (t_wen),
              .waddr_in (tile_waddr),
              .wdata_in (t_wd),
              .wmask_in (t_wm)
          );
        end
      end
    end

    // Read-valid of the read whose data the macros show this cycle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rvalid_q <= 1'b0;
      end else begin
        rvalid_q <= re_i;
      end
    end

    if (NumBanks > 1) begin : g_rmux
      // Bank of the last read, for the read mux in the read-data cycle and after.
      logic [BankW-1:0] bank_q;
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bank_q <= '0;
        end else if (re_i) begin
          bank_q <= rbank;
        end
      end
      assign rdata_mux = tile_rdata[bank_q];
    end else begin : g_rmux_one
      assign rdata_mux = tile_rdata[0];
    end

    always_ff @(posedge clk_i) begin
      if (rvalid_q) begin
        hold_q <= rdata_mux[Width-1:0];
      end
    end

    assign rdata_o = rvalid_q ? rdata_mux[Width-1:0] : hold_q;

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checked out of reset only, because a requester in reset may show its random start state.
  // The range checks are constant-true when Depth is a power of two.
  /* verilator lint_off CMPCONST */
  /* verilator lint_off UNSIGNED */
  a_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> !$isunknown({waddr_i, wmask_i}))
  else $error("zq_ram_1r1w: write with an unknown address or mask");

  a_read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> !$isunknown(raddr_i))
  else $error("zq_ram_1r1w: read with an unknown address");

  a_write_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> 32'(waddr_i) < Depth)
  else $error("zq_ram_1r1w: write address %0d past Depth %0d", $sampled(waddr_i), Depth);

  a_read_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> 32'(raddr_i) < Depth)
  else $error("zq_ram_1r1w: read address %0d past Depth %0d", $sampled(raddr_i), Depth);
  /* verilator lint_on UNSIGNED */
  /* verilator lint_on CMPCONST */
`endif

endmodule
