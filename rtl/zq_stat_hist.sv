// Saturating 64 x 64 IQ histogram of one selected channel, one record per clock.
module zq_stat_hist
  import zq_pkg::*;
#(
    // Unused: the histogram is the same in both builds.
    /* verilator lint_off UNUSEDPARAM */
    parameter zq_cfg_t Cfg = ZqCfgIq
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          rec_valid_i,       // labelled record
    input  logic       [  ZqChannelW-1:0] channel_i,
    input  logic       [     ZqPrepW-1:0] state_i,
    input  zq_sample_t                    i_i,
    input  zq_sample_t                    q_i,
    input  logic                          freeze_i,
    input  logic                          clear_i,
    input  logic       [  ZqChannelW-1:0] select_channel_i,
    input  logic       [     ZqPrepW-1:0] select_state_i,
    input  zq_sample_t                    offset_i_i,
    input  zq_sample_t                    offset_q_i,
    input  logic       [ZqHistShiftW-1:0] shift_i_i,
    input  logic       [ZqHistShiftW-1:0] shift_q_i,
    output logic                          overflow_o,
    output logic                          clearing_o,
    input  logic                          rd_req_i,
    input  logic       [  ZqHistBinW-1:0] rd_bin_i,
    output logic                          rd_done_o,
    output logic       [ZqHistCountW-1:0] rd_data_o
);

  localparam int unsigned AxisW = ZqHistAxisW;
  localparam int unsigned BinW = ZqHistBinW;
  localparam int unsigned DiffW = ZqSampleW + 1;
  localparam int unsigned CountW = ZqHistCountW;
  localparam int unsigned Axes = 2;  // I, then Q

  typedef logic [CountW-1:0] count_t;

  // difference scaled to one axis and clamped
  function automatic logic [AxisW-1:0] axis_bin(input logic [DiffW-1:0] diff,
                                                input logic [ZqHistShiftW-1:0] shift);
    logic signed [DiffW-1:0] scaled;
    scaled = $signed(diff) >>> shift;
    if (scaled < 0) return '0;
    if (scaled > DiffW'(2 ** AxisW - 1)) return '1;
    return scaled[AxisW-1:0];
  endfunction

  // STAGE REGISTERS
  zq_sample_t [Axes-1:0] value;
  zq_sample_t [Axes-1:0] offset;
  logic [Axes-1:0][DiffW-1:0] diff;  // value - offset

  logic s0_valid_q;
  logic [Axes-1:0][DiffW-1:0] s0_diff_q;
  logic [Axes-1:0][ZqHistShiftW-1:0] s0_shift_q;

  logic s1_valid_q;
  logic [BinW-1:0] s1_bin_q;

  logic s2_valid_q;
  logic [BinW-1:0] s2_bin_q;
  logic s2_fwd1_q;  // the record one ahead adds to the same bin
  logic s2_fwd2_q;

  logic s3_valid_q;
  logic [BinW-1:0] s3_bin_q;
  count_t s3_count_q;
  logic s3_overflow_q;

  logic s4_valid_q;
  count_t s4_count_q;

  // Clear, firmware read and RAM
  logic clearing;
  logic pipe_empty;
  logic selected;
  logic take;
  count_t ram_rdata;

  count_t forward;
  count_t base;
  logic saturated;

  // INPUT
  assign selected = (channel_i == select_channel_i) &&
      ((select_state_i == ZqStateAny) || (state_i == select_state_i));
  assign take = rec_valid_i && selected && !freeze_i && !clearing && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= take;
    end
  end

  // The settings travel with the record, so a later change never reaches it. The difference is
  // taken ahead of the stage register, because the record comes from a register and the shift
  // and the clamp fill the next stage. Its add is split, so its carry chain stays short.
  assign value  = {q_i, i_i};
  assign offset = {offset_q_i, offset_i_i};

  for (genvar a = 0; a < Axes; a++) begin : g_axis
    zq_split_add #(
        .Width(DiffW)
    ) u_diff (
        .a_i    ({value[a][ZqSampleW-1], value[a]}),
        .b_i    (~{offset[a][ZqSampleW-1], offset[a]}),
        .carry_i(1'b1),
        .sum_o  (diff[a])
    );
  end

  always_ff @(posedge clk_i) begin
    s0_diff_q  <= diff;
    s0_shift_q <= {shift_q_i, shift_i_i};
  end

  // BIN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_bin_q <= {axis_bin(s0_diff_q[1], s0_shift_q[1]), axis_bin(s0_diff_q[0], s0_shift_q[0])};
  end

  // HAZARDS
  // The RAM read of a record happens here. The two records ahead of it write their bin after
  // this read, so their counts are forwarded in place of the read data.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_fwd1_q  <= 1'b0;
      s2_fwd2_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_fwd1_q  <= s1_valid_q && s2_valid_q && (s2_bin_q == s1_bin_q);
      s2_fwd2_q  <= s1_valid_q && s3_valid_q && (s3_bin_q == s1_bin_q);
    end
  end

  always_ff @(posedge clk_i) begin
    s2_bin_q <= s1_bin_q;
  end

  // INCREMENT
  always_comb begin
    // The read data comes late, so it meets the forwarded counts at the last multiplexer.
    forward = s2_fwd1_q ? s3_count_q : s4_count_q;
    base = (s2_fwd1_q || s2_fwd2_q) ? forward : ram_rdata;
    saturated = &base;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_bin_q      <= s2_bin_q;
    s3_count_q    <= saturated ? base : base + count_t'(1);
    s3_overflow_q <= saturated;
    s4_count_q    <= s3_count_q;
  end

  assign overflow_o = s3_valid_q && s3_overflow_q;

  // STORE
  // The record reads are in the second stage, so the walk starts two cycles after the clear.
  assign pipe_empty = !s0_valid_q && !s1_valid_q && !s2_valid_q && !s3_valid_q;

  zq_stat_store #(
      .Entries(ZqHistBins),
      .Width  (CountW),
      .WalkLag(2)
  ) u_store (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .clearing_o (clearing),
      .idle_i     (pipe_empty),
      .rec_re_i   (s1_valid_q),
      .rec_raddr_i(s1_bin_q),
      .rec_we_i   (s3_valid_q),
      .rec_waddr_i(s3_bin_q),
      .rec_wdata_i(s3_count_q),
      .rdata_o    (ram_rdata),
      .rd_req_i   (rd_req_i),
      .rd_addr_i  (rd_bin_i),
      .rd_done_o  (rd_done_o)
  );

  assign clearing_o = clearing;
  assign rd_data_o  = ram_rdata;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_take_while_clearing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clearing |-> !take)
  else $error("zq_stat_hist: record taken while a clear runs");

  a_read_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_i |-> freeze_i && !clearing)
  else $error("zq_stat_hist: firmware read while the histogram is updated");

  a_fwd_nearest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && s3_valid_q && (s3_bin_q == s2_bin_q) |-> s2_fwd1_q)
  else $error("zq_stat_hist: record one ahead on the same bin not forwarded");

  a_fwd_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (s2_fwd1_q -> s3_valid_q) && (s2_fwd2_q -> s4_valid_q))
  else $error("zq_stat_hist: forwarding from an empty stage");

  a_settings_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !freeze_i |-> $stable(
      {select_channel_i, select_state_i, offset_i_i, offset_q_i, shift_i_i, shift_q_i}
  ))
  else $error("zq_stat_hist: histogram setting changed while not frozen");
`endif

endmodule
