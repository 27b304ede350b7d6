// Single-port RAM wrapper over flops or ASAP7 fakeram macros.
module zq_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 128,
    parameter bit SyncReset = 1'b0,  // rst_ni taken at clock edges, no flop with a clear pin
    localparam int unsigned Aw = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [   Aw-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  import zq_macro_pkg::*;

  localparam bit UseMacro = (Depth * Width) > ZqFlopMaxBits;

  if (Depth < 2) begin : g_bad_depth
    $error("zq_ram_1p: Depth must be at least 2");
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
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= rd_words[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    localparam int unsigned MacroId = pick_macro(ZqMacroRam, Depth, Width);
    localparam int unsigned MacroWords = macro_words(ZqMacroRam, MacroId);
    localparam int unsigned MacroBits = macro_bits(ZqMacroRam, MacroId);
    localparam int unsigned MacroAw = $clog2(MacroWords);
    localparam int unsigned NumBanks = ceil_div(Depth, MacroWords);
    localparam int unsigned NumCols = ceil_div(Width, MacroBits);
    localparam int unsigned PadWidth = NumCols * MacroBits;
    localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1;

    logic [MacroAw-1:0] tile_addr;
    logic [BankW-1:0] bank_sel;
    logic [PadWidth-1:0] wdata_pad;
    // Read data of each bank; entries past NumBanks are zero so the bank mux is 2^n wide.
    logic [PadWidth-1:0] tile_rdata[2**BankW];
    logic rvalid_q;
    // Bits above Width are padding of the last column and are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PadWidth-1:0] rdata_mux;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [Width-1:0] hold_q;

    if (Aw >= MacroAw) begin : g_addr_cut
      assign tile_addr = addr_i[MacroAw-1:0];
    end else begin : g_addr_pad
      assign tile_addr = {{(MacroAw - Aw) {1'b0}}, addr_i};
    end

    if (NumBanks > 1) begin : g_bank_sel
      assign bank_sel = addr_i[Aw-1:MacroAw];
    end else begin : g_one_bank
      assign bank_sel = 1'b0;
    end

    if (PadWidth > Width) begin : g_wdata_pad
      assign wdata_pad = {{(PadWidth - Width) {1'b0}}, wdata_i};
    end else begin : g_wdata_full
      assign wdata_pad = wdata_i;
    end

    for (genvar b = NumBanks; b < 2 ** BankW; b++) begin : g_no_bank
      assign tile_rdata[b] = '0;
    end

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      logic bank_ce;
      assign bank_ce = req_i & (bank_sel == BankW'(b));

      for (genvar c = 0; c < NumCols; c++) begin : g_col
        logic [MacroBits-1:0] t_wd;
        logic [MacroBits-1:0] t_rd;
        assign t_wd = wdata_pad[c*MacroBits+:MacroBits];
        assign tile_rdata[b][c*MacroBits+:MacroBits] = t_rd;

        if (MacroId == 0) begin : g_m
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (t_wd),
              .rd_out (t_rd)
          );
        end else if (MacroId == 1) begin : g_m
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (t_wd),
              .rd_out (t_rd)
          );
        end else if (MacroId == 2) begin : g_m
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (t_wd),
              .rd_out (t_rd)
          );
        end else if (MacroId == 3) begin : g_m
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (t_wd),
              .rd_out (t_rd)
          );
        end else if (MacroId == 4) begin : g_m
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (t_wd),
              .rd_out (t_rd)
          );
        end else if (MacroId == 5) begin : g_m
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (t_wd),
              .rd_out (t_rd)
          );
        end else if (MacroId == 6) begin : g_m
          fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (t_wd),
              .rd_out (t_rd)
          );
        end else if (MacroId == 7) begin : g_m
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (t_wd),
              .rd_out (t_rd)
          );
        end else if (MacroId == 8) begin : g_m
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (t_wd),
              .rd_out (t_rd)
          );
        end else if (MacroId == 9) begin : g_m
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (t_wd),
              .rd_out (t_rd)
          );
        end else if (MacroId == 10) begin : g_m
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (t_wd),
              .rd_out (t_rd)
          );
        end else if (MacroId == 11) begin : g_m
          fakeram_32x46 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (t_wd),
              .rd_out (t_rd)
          );
        end else if (MacroId == 12) begin : g_m
          fakeram_512x8 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (t_wd),
              .rd_out (t_rd)
          );
        end else if (MacroId == 13) begin : g_m
          fakeram_64x20 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (t_wd),
              .rd_out (t_rd)
          );
        end else begin : g_m
          fakeram_64x22 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (t_wd),
              .rd_out (t_rd)
          );
        end
      end
    end

    // Read-valid of the access whose data the macros show this cycle. Read data can feed the
    // write data of a read-modify-write, so a memory whose contents survive reset takes a reset
    // at clock edges here (SyncReset).
    if (SyncReset) begin : g_rvalid_sync
      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          rvalid_q <= 1'b0;
        end else begin
          rvalid_q <= req_i & ~we_i;
        end
      end
    end else begin : g_rvalid
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rvalid_q <= 1'b0;
        end else begin
          rvalid_q <= req_i & ~we_i;
        end
      end
    end

    if (NumBanks > 1) begin : g_rmux
      // Bank of the last read, for the read mux in the read-data cycle and after.
      logic [BankW-1:0] bank_q;
      if (SyncReset) begin : g_bank_sync
        always_ff @(posedge clk_i) begin
          if (!rst_ni) begin
            bank_q <= '0;
          end else if (req_i && !we_i) begin
            bank_q <= bank_sel;
          end
        end
      end else begin : g_bank
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            bank_q <= '0;
          end else if (req_i && !we_i) begin
            bank_q <= bank_sel;
          end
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
  // The range check is constant-true when Depth is a power of two.
  /* verilator lint_off CMPCONST */
  /* verilator lint_off UNSIGNED */
  a_request_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("zq_ram_1p: request with an unknown address or write enable");

  a_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> 32'(addr_i) < Depth)
  else $error("zq_ram_1p: address %0d past Depth %0d", $sampled(addr_i), Depth);
  /* verilator lint_on UNSIGNED */
  /* verilator lint_on CMPCONST */
`endif

endmodule
