// Single-port RAM wrapper over flops or ASAP7 fakeram macros.
module zq_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 128,
    localparam int unsigned Aw = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [   Aw-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacro = (Depth * Width) > FlopMaxBits;

  // Candidate macros: ASAP7 fakeram7_* and fakeram_* (single port, no write mask).
  localparam int unsigned NumMacros = 15;
  localparam int unsigned MacroHalo = 300;  // keep-out on each side, in 10 nm units (3 um)

  // Constant functions, run at elaboration only: no line coverage.
  /* verilator coverage_off */
  // Words, bits, LEF width and height (10 nm units) of macro id.
  function automatic int unsigned macro_words(int unsigned id);
    unique case (id)
      0: return 128;  // fakeram7_128x64
      1: return 2048;  // fakeram7_2048x39
      2: return 256;  // fakeram7_256x256
      3: return 256;  // fakeram7_256x32
      4: return 256;  // fakeram7_256x34
      5: return 64;  // fakeram7_64x21
      6: return 64;  // fakeram7_64x25
      7: return 64;  // fakeram7_64x256
      8: return 64;  // fakeram7_64x28
      9: return 256;  // fakeram_256x128
      10: return 256;  // fakeram_256x64
      11: return 32;  // fakeram_32x46
      12: return 512;  // fakeram_512x8
      13: return 64;  // fakeram_64x20
      default: return 64;  // fakeram_64x22
    endcase
  endfunction

  function automatic int unsigned macro_bits(int unsigned id);
    unique case (id)
      0: return 64;
      1: return 39;
      2: return 256;
      3: return 32;
      4: return 34;
      5: return 21;
      6: return 25;
      7: return 256;
      8: return 28;
      9: return 128;
      10: return 64;
      11: return 46;
      12: return 8;
      13: return 20;
      default: return 22;
    endcase
  endfunction

  function automatic longint unsigned macro_footprint(int unsigned id);
    longint unsigned w, h;
    unique case (id)
      0: begin
        w = 1672;
        h = 2160;
      end
      1: begin
        w = 2033;
        h = 16660;
      end
      2: begin
        w = 3325;
        h = 8400;
      end
      3: begin
        w = 836;
        h = 4200;
      end
      4: begin
        w = 893;
        h = 4200;
      end
      5: begin
        w = 551;
        h = 1120;
      end
      6: begin
        w = 1311;
        h = 600;
      end
      7: begin
        w = 3325;
        h = 4680;
      end
      8: begin
        w = 1463;
        h = 600;
      end
      9: begin
        w = 1672;
        h = 8400;
      end
      10: begin
        w = 1672;
        h = 4200;
      end
      11: begin
        w = 608;
        h = 1120;
      end
      12: begin
        w = 418;
        h = 4200;
      end
      13: begin
        w = 532;
        h = 1120;
      end
      default: begin
        w = 589;
        h = 1120;
      end
    endcase
    return (w + 2 * MacroHalo) * (h + 2 * MacroHalo);
  endfunction

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // The macro whose grid (tiles in depth x tiles in width) covers Depth x Width with the least
  // placed area (LEF footprint plus halo); ties go to fewer tiles, then to the lower id.
  function automatic int unsigned pick_macro(int unsigned depth, int unsigned width);
    int unsigned best_id, best_tiles, tiles;
    longint unsigned best_cost, cost;
    best_id = 0;
    best_tiles = 0;
    best_cost = 0;
    for (int unsigned id = 0; id < NumMacros; id++) begin
      tiles = ceil_div(depth, macro_words(id)) * ceil_div(width, macro_bits(id));
      cost  = longint'(tiles) * macro_footprint(id);
      if (id == 0 || cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
        best_id = id;
        best_tiles = tiles;
        best_cost = cost;
      end
    end
    return best_id;
  endfunction
  /* verilator coverage_on */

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

    localparam int unsigned MacroId = pick_macro(Depth, Width);
    localparam int unsigned MacroWords = macro_words(MacroId);
    localparam int unsigned MacroBits = macro_bits(MacroId);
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

    // Read-valid of the access whose data the macros show this cycle.
    always_ff @(posedge clk_i) begin
      rvalid_q <= req_i & ~we_i;
    end

    if (NumBanks > 1) begin : g_rmux
      // Bank of the last read, for the read mux in the read-data cycle and after.
      logic [BankW-1:0] bank_q;
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          bank_q <= bank_sel;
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

endmodule
