// Channel map with per-role index bitmaps and role counts.
module zq_channel_map #(
    parameter zq_pkg::zq_cfg_t Cfg = zq_pkg::ZqCfgIq,
    localparam int unsigned Channels = Cfg.channels,
    localparam int unsigned SelectW = $clog2(Channels),
    localparam int unsigned CountW = zq_pkg::ZqCountW
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                  [ SelectW-1:0] channel_i,
    input  zq_pkg::zq_map_entry_t                entry_i,
    input  logic                                 wr_i,
    output zq_pkg::zq_map_entry_t                old_entry_o,
    output logic                                 index_used_o,
    output zq_pkg::zq_map_entry_t [Channels-1:0] map_o,
    output logic                  [  CountW-1:0] check_count_o,
    output logic                  [  CountW-1:0] data_count_o,
    output logic                                 dense_o
);

  import zq_pkg::ZqRoleCheck, zq_pkg::ZqRoleData, zq_pkg::ZqIndexW, zq_pkg::zq_map_entry_t;

  localparam int unsigned LowW = 4;
  localparam int unsigned GroupSize = 1 << LowW;
  localparam int unsigned Groups = Channels / GroupSize;
  localparam int unsigned HighW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned Indices = 1 << ZqIndexW;
  localparam int unsigned Roles = 2;
  localparam int unsigned IndexGroupSize = 16;
  localparam int unsigned IndexGroups = Indices / IndexGroupSize;

  if ((Channels < GroupSize) || (Channels != (1 << SelectW)) || (Channels > (1 << zq_pkg::ZqChannelW)))
  begin : g_bad_channels
    $error("zq_channel_map: Channels must be a power of two from 16 to 256");
  end

  zq_map_entry_t [Channels-1:0] map_q;
  zq_map_entry_t [Groups-1:0] group_q;
  zq_map_entry_t old_q;
  logic [Roles-1:0][Indices-1:0] used_q;
  logic index_used_q;
  logic [Roles-1:0][CountW-1:0] count_q;
  logic [Roles-1:0][CountW-1:0] count_d;
  logic [Roles-1:0][Indices-1:0] dense_mask;
  logic [Roles-1:0][IndexGroups-1:0] group_dense_q;
  logic checks_mapped_q;
  logic dense_q;
  zq_map_entry_t entry;
  logic [HighW-1:0] group_select;

  // Reserved bits are never stored.
  always_comb begin
    entry = entry_i;
    entry.reserved = '0;
  end

  if (Groups > 1) begin : g_high
    assign group_select = channel_i[LowW+:HighW];
  end else begin : g_one_group
    assign group_select = '0;
  end

  // STORAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_q <= '0;
    end else if (wr_i) begin
      map_q[channel_i] <= entry;
    end
  end

  assign map_o = map_q;

  // READ, TWO STAGES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
      old_q   <= '0;
    end else begin
      for (int unsigned g = 0; g < Groups; g++) begin
        group_q[g] <= map_q[g*GroupSize+int'(channel_i[LowW-1:0])];
      end
      old_q <= group_q[group_select];
    end
  end

  assign old_entry_o = old_q;

  // INDEX LOOKUP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_used_q <= 1'b0;
    end else begin
      index_used_q <= used_q[entry_i.role][entry_i.index];
    end
  end

  assign index_used_o = index_used_q;

  // BITMAPS AND COUNTS
  // The write uses the entry read back for the same channel to retire its old index.
  always_comb begin
    count_d = count_q;
    if (old_q.enable) begin
      count_d[old_q.role] = count_d[old_q.role] - CountW'(1);
    end
    if (entry.enable) begin
      count_d[entry.role] = count_d[entry.role] + CountW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q  <= '0;
      count_q <= '0;
    end else if (wr_i) begin
      if (old_q.enable) begin
        used_q[old_q.role][old_q.index] <= 1'b0;
      end
      if (entry.enable) begin
        used_q[entry.role][entry.index] <= 1'b1;
      end
      count_q <= count_d;
    end
  end

  assign check_count_o = count_q[ZqRoleCheck];
  assign data_count_o  = count_q[ZqRoleData];

  // DENSE CHECK
  always_comb begin
    for (int unsigned r = 0; r < Roles; r++) begin
      for (int unsigned i = 0; i < Indices; i++) begin
        dense_mask[r][i] = CountW'(i) < count_q[r];
      end
    end
  end

  // Two stages, as the compare of every index is too long for one cycle. A map write settles here
  // two cycles later, well before the check of the next transaction.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_dense_q   <= '0;
      checks_mapped_q <= 1'b0;
      dense_q         <= 1'b0;
    end else begin
      for (int unsigned r = 0; r < Roles; r++) begin
        for (int unsigned g = 0; g < IndexGroups; g++) begin
          group_dense_q[r][g] <= used_q[r][g*IndexGroupSize+:IndexGroupSize] ==
              dense_mask[r][g*IndexGroupSize+:IndexGroupSize];
        end
      end
      checks_mapped_q <= count_q[ZqRoleCheck] != '0;
      dense_q <= (&group_dense_q) && checks_mapped_q;
    end
  end

  assign dense_o = dense_q;

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose.
  /* verilator lint_off SYNCASYNCNET */
  a_check_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      used_q[ZqRoleCheck]
  ) == int'(count_q[ZqRoleCheck]))
  else $error("zq_channel_map: check bitmap and CHECK_COUNT disagree");

  a_data_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      used_q[ZqRoleData]
  ) == int'(count_q[ZqRoleData]))
  else $error("zq_channel_map: data bitmap and DATA_COUNT disagree");

  a_dense_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      wr_i
  ) && !$past(
      wr_i, 2
  ) |-> dense_q == ((used_q == dense_mask) && (count_q[ZqRoleCheck] != '0)))
  else $error("zq_channel_map: dense flag disagrees with the settled bitmaps");

  a_write_read_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_i |-> old_q == map_q[channel_i])
  else $error("zq_channel_map: write without a settled read of its channel");

  // Bitmaps rebuilt from the map: a shared index shows as a count above the bitmap's.
  logic [Roles-1:0][Indices-1:0] map_used;
  logic [Roles-1:0][ CountW-1:0] map_count;

  always_comb begin
    map_used  = '0;
    map_count = '0;
    for (int unsigned c = 0; c < Channels; c++) begin
      if (map_q[c].enable) begin
        map_used[map_q[c].role][map_q[c].index] = 1'b1;
        map_count[map_q[c].role] = map_count[map_q[c].role] + CountW'(1);
      end
    end
  end

  a_bitmap_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q == map_used && count_q == map_count)
  else $error("zq_channel_map: index bitmaps or counts disagree with the map");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
