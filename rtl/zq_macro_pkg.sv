// ASAP7 SRAM macro tables and the macro choice of the RAM wrappers.
package zq_macro_pkg;

  localparam int unsigned ZqFlopMaxBits = 4096;  // larger arrays go to macros
  localparam int unsigned ZqMacroHalo = 300;  // keep-out on each side, in 10 nm units (3 um)

  typedef enum logic {
    ZqMacroRam,     // fakeram: single port, no write mask
    ZqMacroRegfile  // fakeregfile: 1R1W with a bit write mask
  } zq_macro_family_e;

  // Elaboration-only functions: no line coverage.
  /* verilator coverage_off */
  // The ids must match the order of the instance chain in zq_ram_1p and zq_ram_1r1w.
  function automatic int unsigned macro_count(zq_macro_family_e family);
    return (family == ZqMacroRegfile) ? 3 : 15;
  endfunction

  // Words of a macro
  function automatic int unsigned macro_words(zq_macro_family_e family, int unsigned id);
    if (family == ZqMacroRegfile) begin
      unique case (id)
        0: return 128;  // fakeregfile_128x64
        1: return 64;  // fakeregfile_64x64
        default: return 32;  // fakeregfile_32x46
      endcase
    end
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

  // Bits of a word
  function automatic int unsigned macro_bits(zq_macro_family_e family, int unsigned id);
    if (family == ZqMacroRegfile) begin
      unique case (id)
        0: return 64;
        1: return 64;
        default: return 46;
      endcase
    end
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

  // Placed area: LEF width and height in 10 nm units, each plus the halo on both sides
  function automatic longint unsigned macro_footprint(zq_macro_family_e family, int unsigned id);
    longint unsigned w, h;
    if (family == ZqMacroRegfile) begin
      unique case (id)
        0: begin
          w = 836;
          h = 3360;
        end
        1: begin
          w = 836;
          h = 2800;
        end
        default: begin
          w = 608;
          h = 1680;
        end
      endcase
    end else begin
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
    end
    return (w + 2 * ZqMacroHalo) * (h + 2 * ZqMacroHalo);
  endfunction

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // The macro whose grid (tiles in depth x tiles in width) covers depth x width with the least
  // placed area; ties go to fewer tiles, then to the lower id.
  function automatic int unsigned pick_macro(zq_macro_family_e family, int unsigned depth,
                                             int unsigned width);
    int unsigned best_id, best_tiles, tiles;
    longint unsigned best_cost, cost;
    best_id = 0;
    best_tiles = 0;
    best_cost = 0;
    for (int unsigned id = 0; id < macro_count(family); id++) begin
      tiles = ceil_div(depth, macro_words(family, id)) * ceil_div(width, macro_bits(family, id));
      cost  = longint'(tiles) * macro_footprint(family, id);
      if (id == 0 || cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
        best_id = id;
        best_tiles = tiles;
        best_cost = cost;
      end
    end
    return best_id;
  endfunction
  /* verilator coverage_on */

endpackage
