// Saturating moment accumulators per channel and prepared state, one record per clock.
module zq_stat_moments
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgIq,
    localparam int unsigned Entries = Cfg.channels * ZqStates,
    localparam int unsigned EntryAw = $clog2(Entries)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              rec_valid_i,  // labelled record
    input  logic             [ZqChannelW-1:0] channel_i,
    input  logic             [   ZqPrepW-1:0] state_i,
    input  zq_sample_t                        i_i,
    input  zq_sample_t                        q_i,
    input  logic                              freeze_i,
    input  logic                              clear_i,
    output logic                              skipped_o,
    output logic                              overflow_o,
    output logic                              clearing_o,
    input  logic                              rd_req_i,
    input  logic             [   EntryAw-1:0] rd_entry_i,
    output logic                              rd_done_o,
    output zq_moment_entry_t                  rd_data_o
);

  localparam int unsigned Fields = ZqMomentFields;
  localparam int unsigned HalfW = ZqMomentW / 2;
  localparam int unsigned ProductW = 2 * ZqSampleW;
  localparam logic [Fields-1:0] SignedField = 6'b100110;  // SUM_IQ, SUM_Q, SUM_I

  localparam int unsigned ByteW = 8;
  localparam int unsigned NibbleW = 4;
  localparam int unsigned PartW = ByteW + NibbleW + 2;  // a byte by a nibble, both signed
  localparam int unsigned JoinW = PartW + NibbleW;

  // byte products, and the nibble of b that halves each
  localparam int unsigned BytePairs = 4;
  localparam int unsigned PairHigh = 0;  // high byte by high byte
  localparam int unsigned PairLow = 1;  // low byte by low byte
  localparam int unsigned PairHighLow = 2;  // high byte of a by low byte of b
  localparam int unsigned PairLowHigh = 3;  // low byte of a by high byte of b
  localparam int unsigned Halves = 2;  // low nibble of b, then high nibble

  // bases of the low-half adds: the record one ahead before its saturation, on either limit, or
  // any other source
  localparam int unsigned LowBases = 4;
  localparam int unsigned BaseChain = 0;
  localparam int unsigned BaseMax = 1;
  localparam int unsigned BaseMin = 2;
  localparam int unsigned BaseFar = 3;

  // bases of the high-half adds: the record one ahead, or the base staged with the low half
  localparam int unsigned HighBases = 2;
  localparam logic BaseNear = 1'b0;
  localparam logic BaseStaged = 1'b1;

  typedef logic [HalfW-1:0] half_t;

  typedef struct packed {
    logic chain;
    logic max;
    logic min;
  } lo_pick_t;

  typedef struct packed {
    logic stage3;
    logic stage4;
    logic stage5;
    logic stage6;
    logic ram;
  } base_sel_t;

  localparam int unsigned Products = 3;  // I * I, Q * Q, I * Q

  // byte products of two samples, the low bytes unsigned and the high bytes signed
  typedef struct packed {
    logic signed [2*ByteW-1:0] high;      // high byte by high byte
    logic [2*ByteW-1:0]        low;       // low byte by low byte
    logic signed [2*ByteW:0]   high_low;  // high byte of a by low byte of b
    logic signed [2*ByteW:0]   low_high;  // low byte of a by high byte of b
  } byte_products_t;

  typedef logic [ZqMomentW-1:0] field_t;
  typedef logic [BytePairs-1:0][Halves-1:0][PartW-1:0] parts_t;

  // saturation limits of a field
  function automatic field_t limit_max(input logic [2:0] field);
    return SignedField[field] ? {1'b0, {(ZqMomentW - 1) {1'b1}}} : '1;
  endfunction

  function automatic field_t limit_min(input logic [2:0] field);
    return SignedField[field] ? {1'b1, {(ZqMomentW - 1) {1'b0}}} : '0;
  endfunction

  // a high-half sum past the upper or lower limit of a field
  function automatic logic past_max(input logic [2:0] field, input logic base_sign,
                                    input logic delta_sign, input logic [HalfW:0] sum);
    return SignedField[field] ? !base_sign && !delta_sign && sum[HalfW-1] : sum[HalfW];
  endfunction

  // a byte product from its halves by the low and the high nibble of b
  function automatic logic signed [JoinW-1:0] join_halves(input logic [Halves-1:0][PartW-1:0] half);
    return JoinW'($signed(half[0])) + (JoinW'($signed(half[1])) <<< NibbleW);
  endfunction

  function automatic logic past_min(input logic [2:0] field, input logic base_sign,
                                    input logic delta_sign, input logic [HalfW:0] sum);
    return SignedField[field] && base_sign && delta_sign && !sum[HalfW-1];
  endfunction

  // STAGE REGISTERS
  logic s0_valid_q;
  logic [EntryAw-1:0] s0_addr_q;
  zq_sample_t s0_i_q;
  zq_sample_t s0_q_q;

  logic sn_valid_q;  // byte-by-nibble products
  logic [EntryAw-1:0] sn_addr_q;
  zq_sample_t sn_i_q;
  zq_sample_t sn_q_q;
  parts_t [Products-1:0] sn_parts_q;

  logic s1_valid_q;
  logic [EntryAw-1:0] s1_addr_q;
  zq_sample_t s1_i_q;
  zq_sample_t s1_q_q;
  byte_products_t [Products-1:0] s1_bytes_q;

  logic hazard1;  // the record one ahead updates the same entry
  logic hazard2;
  logic hazard3;
  logic hazard4;

  logic s2_valid_q;
  logic [EntryAw-1:0] s2_addr_q;
  field_t [Fields-1:0] s2_delta_q;
  logic s2_fwd1_q;  // the record one ahead updates the same entry
  logic s2_fwd2_q;
  logic s2_fwd3_q;
  logic s2_fwd4_q;
  zq_moment_entry_t s2_ram_q;  // read data of the entry, registered
  // Each field's low half reads a select copy of its own, which synthesis must not join, to keep
  // the load on each copy at one field.
  (* keep *) base_sel_t [Fields-1:0] s2_lo_sel_q;  // base of the low half
  base_sel_t lo_sel_d;
  base_sel_t s2_hi_sel_q;  // base of the high half, when the record one ahead is another entry

  logic s3_valid_q;
  logic [EntryAw-1:0] s3_addr_q;
  logic s3_fwd1_q;
  lo_pick_t [Fields-1:0] s3_lo_pick_q;  // low half on the limit the record one ahead reached
  logic [Fields-1:0][HalfW:0] s3_lo_chain_q;  // carry and low half on the forwarded base
  logic [Fields-1:0][HalfW:0] s3_lo_max_q;  // the same on the upper limit
  logic [Fields-1:0][HalfW:0] s3_lo_min_q;  // the same on the lower limit
  half_t [Fields-1:0] s3_hi_base_q;
  half_t [Fields-1:0] s3_hi_delta_q;

  logic s4_valid_q;
  logic [EntryAw-1:0] s4_addr_q;
  zq_moment_entry_t s4_value_q;
  logic [Fields-1:0] s4_sat_max_q;
  logic [Fields-1:0] s4_sat_min_q;

  logic s5_valid_q;
  logic [EntryAw-1:0] s5_addr_q;
  zq_moment_entry_t s5_value_q;

  logic s6_valid_q;
  zq_moment_entry_t s6_value_q;

  // Clear, firmware read and RAM
  logic clearing;
  logic pipe_empty;
  logic take;
  zq_moment_entry_t ram_rdata;

  // Stage results
  zq_sample_t [Products-1:0] factor_a;
  zq_sample_t [Products-1:0] factor_b;
  parts_t [Products-1:0] parts;
  byte_products_t [Products-1:0] byte_products;
  logic [Products-1:0][ProductW-1:0] product;
  zq_moment_entry_t s3_value;
  logic [Fields-1:0] s3_sat_max;
  logic [Fields-1:0] s3_sat_min;

  // INPUT
  // A clear in force this cycle already skips the record.
  assign take = rec_valid_i && !freeze_i && !clearing && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      skipped_o  <= 1'b0;
    end else begin
      s0_valid_q <= take;
      skipped_o  <= rec_valid_i && !take;
    end
  end

  always_ff @(posedge clk_i) begin
    s0_i_q    <= i_i;
    s0_q_q    <= q_i;
    s0_addr_q <= EntryAw'({channel_i, 1'b0}) + EntryAw'(channel_i) + EntryAw'(state_i);
  end

  // PRODUCTS
  // A 16 x 16 product takes three stages: byte-by-nibble products, their joins into the four byte
  // products, and the sum of those. Whole byte products in one stage missed the clock at the slow
  // corner in some synthesis runs, once their factors fan out to three multipliers.
  assign factor_a = {s0_i_q, s0_q_q, s0_i_q};
  assign factor_b = {s0_q_q, s0_q_q, s0_i_q};

  for (genvar p = 0; p < Products; p++) begin : g_product
    logic signed [ByteW:0] a_low;
    logic signed [ByteW-1:0] a_high;
    logic signed [NibbleW:0] b_low_lo;  // nibbles of b, zero-extended but for the sign nibble
    logic signed [NibbleW:0] b_low_hi;
    logic signed [NibbleW:0] b_high_lo;
    logic signed [NibbleW-1:0] b_high_hi;

    assign a_low = $signed({1'b0, factor_a[p][ByteW-1:0]});
    assign a_high = factor_a[p][ZqSampleW-1:ByteW];
    assign b_low_lo = $signed({1'b0, factor_b[p][NibbleW-1:0]});
    assign b_low_hi = $signed({1'b0, factor_b[p][ByteW-1:NibbleW]});
    assign b_high_lo = $signed({1'b0, factor_b[p][ByteW+NibbleW-1:ByteW]});
    assign b_high_hi = factor_b[p][ZqSampleW-1:ByteW+NibbleW];

    assign parts[p][PairHigh][0] = PartW'(a_high * b_high_lo);
    assign parts[p][PairHigh][1] = PartW'(a_high * b_high_hi);
    assign parts[p][PairLow][0] = PartW'(a_low * b_low_lo);
    assign parts[p][PairLow][1] = PartW'(a_low * b_low_hi);
    assign parts[p][PairHighLow][0] = PartW'(a_high * b_low_lo);
    assign parts[p][PairHighLow][1] = PartW'(a_high * b_low_hi);
    assign parts[p][PairLowHigh][0] = PartW'(a_low * b_high_lo);
    assign parts[p][PairLowHigh][1] = PartW'(a_low * b_high_hi);

    assign byte_products[p].high = (2 * ByteW)'(join_halves(sn_parts_q[p][PairHigh]));
    assign byte_products[p].low = (2 * ByteW)'(join_halves(sn_parts_q[p][PairLow]));
    assign byte_products[p].high_low = (2 * ByteW + 1)'(join_halves(sn_parts_q[p][PairHighLow]));
    assign byte_products[p].low_high = (2 * ByteW + 1)'(join_halves(sn_parts_q[p][PairLowHigh]));

    assign product[p] = $signed(
        {s1_bytes_q[p].high, s1_bytes_q[p].low}
    ) + (ProductW'(s1_bytes_q[p].high_low) <<< ByteW) +
        (ProductW'(s1_bytes_q[p].low_high) <<< ByteW);
  end

  // STAGE N
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sn_valid_q <= 1'b0;
    end else begin
      sn_valid_q <= s0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sn_addr_q  <= s0_addr_q;
    sn_i_q     <= s0_i_q;
    sn_q_q     <= s0_q_q;
    sn_parts_q <= parts;
  end

  // STAGE 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= sn_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_addr_q <= sn_addr_q;
    s1_i_q    <= sn_i_q;
    s1_q_q    <= sn_q_q;
    s1_bytes_q <= byte_products;
  end

  // PRODUCTS AND HAZARDS
  // The RAM read of a record happens a stage earlier and its data is registered, so the adder
  // starts from a flop. The four records ahead of it write their entry after that read, so their
  // results are forwarded in place of the read data.
  assign hazard1 = s1_valid_q && s2_valid_q && (s2_addr_q == s1_addr_q);
  assign hazard2 = s1_valid_q && s3_valid_q && (s3_addr_q == s1_addr_q);
  assign hazard3 = s1_valid_q && s4_valid_q && (s4_addr_q == s1_addr_q);
  assign hazard4 = s1_valid_q && s5_valid_q && (s5_addr_q == s1_addr_q);

  assign lo_sel_d = '{
          stage3: hazard1,
          stage4: !hazard1 && hazard2,
          stage5: !hazard1 && !hazard2 && hazard3,
          stage6: !hazard1 && !hazard2 && !hazard3 && hazard4,
          ram: !hazard1 && !hazard2 && !hazard3 && !hazard4
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_fwd1_q   <= 1'b0;
      s2_fwd2_q   <= 1'b0;
      s2_fwd3_q   <= 1'b0;
      s2_fwd4_q   <= 1'b0;
      s2_lo_sel_q <= {Fields{base_sel_t'{ram: 1'b1, default: 1'b0}}};
      s2_hi_sel_q <= '{ram: 1'b1, default: 1'b0};
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_fwd1_q <= hazard1;
      s2_fwd2_q <= hazard2;
      s2_fwd3_q <= hazard3;
      s2_fwd4_q <= hazard4;
      s2_lo_sel_q <= {Fields{lo_sel_d}};
      s2_hi_sel_q <= '{
          stage3: 1'b0,
          stage4: hazard2,
          stage5: !hazard2 && hazard3,
          stage6: !hazard2 && !hazard3 && hazard4,
          ram: !hazard2 && !hazard3 && !hazard4
      };
    end
  end

  // The squares are never negative, so only the product I * Q is sign-extended.
  always_ff @(posedge clk_i) begin
    s2_addr_q <= s1_addr_q;
    s2_ram_q <= ram_rdata;
    s2_delta_q[ZqMomCount] <= field_t'(1);
    s2_delta_q[ZqMomSumI] <= field_t'(s1_i_q);
    s2_delta_q[ZqMomSumQ] <= field_t'(s1_q_q);
    s2_delta_q[ZqMomSumII] <= field_t'(product[0]);
    s2_delta_q[ZqMomSumQQ] <= field_t'(product[1]);
    s2_delta_q[ZqMomSumIQ] <= field_t'($signed(product[2]));
  end

  // LOW HALF
  // The base of the low half comes from the nearest record ahead on the same entry. The record
  // one ahead is still in the high-half stage, so its low half is taken before its own
  // saturation, and the sums on both limits are kept in case that saturation happens.
  // That record feeds back in one cycle, so the delta is added to its three low halves and to
  // the base from the other sources in parallel, and the sum is picked after the adds, while the
  // selects fan out. Each add is split with its upper part formed for both carries.
  for (genvar f = 0; f < Fields; f++) begin : g_low
    half_t [LowBases-1:0] base;
    logic [LowBases-1:0][HalfW:0] sum;
    half_t base_hi;
    half_t delta_lo;
    field_t delta;
    logic [HalfW:0] near_sum;

    assign delta = s2_delta_q[f];
    assign delta_lo = delta[HalfW-1:0];

    assign base[BaseChain] = s3_lo_chain_q[f][HalfW-1:0];
    assign base[BaseMax] = s3_lo_max_q[f][HalfW-1:0];
    assign base[BaseMin] = s3_lo_min_q[f][HalfW-1:0];

    // One-hot selects straight from flops, because each drives a whole entry of read data.
    assign base[BaseFar] = ({HalfW{s2_lo_sel_q[f].stage4}} & s4_value_q[f][HalfW-1:0]) |
        ({HalfW{s2_lo_sel_q[f].stage5}} & s5_value_q[f][HalfW-1:0]) |
        ({HalfW{s2_lo_sel_q[f].stage6}} & s6_value_q[f][HalfW-1:0]) |
        ({HalfW{s2_lo_sel_q[f].ram}} & s2_ram_q[f][HalfW-1:0]);
    assign base_hi = ({HalfW{s2_hi_sel_q.stage4}} & s4_value_q[f][ZqMomentW-1:HalfW]) |
        ({HalfW{s2_hi_sel_q.stage5}} & s5_value_q[f][ZqMomentW-1:HalfW]) |
        ({HalfW{s2_hi_sel_q.stage6}} & s6_value_q[f][ZqMomentW-1:HalfW]) |
        ({HalfW{s2_hi_sel_q.ram}} & s2_ram_q[f][ZqMomentW-1:HalfW]);

    for (genvar b = 0; b < LowBases; b++) begin : g_add
      zq_split_add #(
          .Width(HalfW + 1)
      ) u_add (
          .a_i    ({1'b0, base[b]}),
          .b_i    ({1'b0, delta_lo}),
          .carry_i(1'b0),
          .sum_o  (sum[b])
      );
    end

    assign near_sum = ({(HalfW + 1) {s3_lo_pick_q[f].chain}} & sum[BaseChain]) |
        ({(HalfW + 1) {s3_lo_pick_q[f].max}} & sum[BaseMax]) |
        ({(HalfW + 1) {s3_lo_pick_q[f].min}} & sum[BaseMin]);

    always_ff @(posedge clk_i) begin
      s3_lo_chain_q[f] <= s2_lo_sel_q[f].stage3 ? near_sum : sum[BaseFar];
      s3_lo_max_q[f]   <= {1'b0, limit_max(3'(f)) [HalfW-1:0]} + {1'b0, delta_lo};
      s3_lo_min_q[f]   <= {1'b0, limit_min(3'(f)) [HalfW-1:0]} + {1'b0, delta_lo};
      s3_hi_base_q[f]  <= base_hi;
      s3_hi_delta_q[f] <= delta[ZqMomentW-1:HalfW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_fwd1_q  <= 1'b0;
      for (int unsigned f = 0; f < Fields; f++) begin
        s3_lo_pick_q[f] <= '{chain: 1'b1, default: 1'b0};
      end
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_fwd1_q  <= s2_fwd1_q;
      for (int unsigned f = 0; f < Fields; f++) begin
        s3_lo_pick_q[f] <= '{
            chain: !(s2_fwd1_q && (s3_sat_max[f] || s3_sat_min[f])),
            max: s2_fwd1_q && s3_sat_max[f],
            min: s2_fwd1_q && s3_sat_min[f]
        };
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s3_addr_q <= s2_addr_q;
  end

  // HIGH HALF AND SATURATION
  // The record one ahead comes back from stage 4 and the carry from the low half, so the high half
  // is added for both bases and both carries, each with its own limit check, and picked last.
  for (genvar f = 0; f < Fields; f++) begin : g_high
    logic [HalfW:0] lo;
    logic carry;
    half_t [HighBases-1:0] base;
    logic [HighBases-1:0][1:0][HalfW:0] sum;  // by base and carry
    logic [HighBases-1:0][1:0] sum_over;
    logic [HighBases-1:0][1:0] sum_under;
    logic pick;
    half_t hi_sum;
    logic over;
    logic under;

    assign lo = ({(HalfW + 1) {s3_lo_pick_q[f].chain}} & s3_lo_chain_q[f]) |
        ({(HalfW + 1) {s3_lo_pick_q[f].max}} & s3_lo_max_q[f]) |
        ({(HalfW + 1) {s3_lo_pick_q[f].min}} & s3_lo_min_q[f]);
    assign carry = lo[HalfW];
    assign base[BaseNear] = s4_value_q[f][ZqMomentW-1:HalfW];
    assign base[BaseStaged] = s3_hi_base_q[f];

    for (genvar b = 0; b < HighBases; b++) begin : g_base
      for (genvar c = 0; c < 2; c++) begin : g_carry
        zq_split_add #(
            .Width(HalfW + 1)
        ) u_add (
            .a_i    ({1'b0, base[b]}),
            .b_i    ({1'b0, s3_hi_delta_q[f]}),
            .carry_i(1'(c)),
            .sum_o  (sum[b][c])
        );

        assign sum_over[b][c] = past_max(
            3'(f), base[b][HalfW-1], s3_hi_delta_q[f][HalfW-1], sum[b][c]
        );
        assign sum_under[b][c] = past_min(
            3'(f), base[b][HalfW-1], s3_hi_delta_q[f][HalfW-1], sum[b][c]
        );
      end
    end

    assign pick   = s3_fwd1_q ? BaseNear : BaseStaged;
    assign hi_sum = sum[pick][carry][HalfW-1:0];
    assign over   = sum_over[pick][carry];
    assign under  = sum_under[pick][carry];

    always_comb begin
      s3_sat_max[f] = over;
      s3_sat_min[f] = under;
      if (over) begin
        s3_value[f] = limit_max(3'(f));
      end else if (under) begin
        s3_value[f] = limit_min(3'(f));
      end else begin
        s3_value[f] = {hi_sum, lo[HalfW-1:0]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_addr_q    <= s3_addr_q;
    s4_value_q   <= s3_value;
    s4_sat_max_q <= s3_sat_max;
    s4_sat_min_q <= s3_sat_min;
    s5_addr_q    <= s4_addr_q;
    s5_value_q   <= s4_value_q;
    s6_value_q   <= s5_value_q;
  end

  assign overflow_o = s4_valid_q && |{s4_sat_max_q, s4_sat_min_q};

  // STORE
  // A firmware read is served once the pipeline is empty, which it becomes because reads are
  // allowed only while frozen.
  assign pipe_empty = !s0_valid_q && !sn_valid_q && !s1_valid_q && !s2_valid_q && !s3_valid_q &&
      !s4_valid_q;

  zq_stat_store #(
      .Entries(Entries),
      .Width  (ZqMomentEntryW),
      .WalkLag(2)
  ) u_store (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .clearing_o (clearing),
      .idle_i     (pipe_empty),
      .rec_re_i   (sn_valid_q),
      .rec_raddr_i(sn_addr_q),
      .rec_we_i   (s4_valid_q),
      .rec_waddr_i(s4_addr_q),
      .rec_wdata_i(s4_value_q),
      .rdata_o    (ram_rdata),
      .rd_req_i   (rd_req_i),
      .rd_addr_i  (rd_entry_i),
      .rd_done_o  (rd_done_o)
  );

  assign clearing_o = clearing;
  assign rd_data_o  = ram_rdata;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_take_while_clearing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clearing |-> !take)
  else $error("zq_stat_moments: record taken while a clear runs");

  a_read_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_i |-> freeze_i && !clearing)
  else $error("zq_stat_moments: firmware read while the moments are updated");

  // The nearest record ahead on the same entry is the one forwarded.
  a_fwd_nearest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && s3_valid_q && (s3_addr_q == s2_addr_q) |-> s2_fwd1_q)
  else $error("zq_stat_moments: record one ahead on the same entry not forwarded");

  for (genvar f = 0; f < Fields; f++) begin : g_pick_check
    a_lo_pick :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s3_valid_q |-> s3_lo_pick_q[f].max == (s3_fwd1_q && s4_sat_max_q[f]) &&
        s3_lo_pick_q[f].min == (s3_fwd1_q && s4_sat_min_q[f]) &&
        $onehot(
        s3_lo_pick_q[f]
    ))
    else $error("zq_stat_moments: low half not picked by the saturation of the record ahead");
  end

  a_base_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(
      s2_lo_sel_q[0]
  ) && $onehot(
      s2_hi_sel_q
  ) && !s2_hi_sel_q.stage3 && s2_lo_sel_q[0].stage3 == s2_fwd1_q &&
      s2_lo_sel_q[0].ram == !(s2_fwd1_q || s2_fwd2_q || s2_fwd3_q || s2_fwd4_q))
  else $error("zq_stat_moments: base select not one-hot or not the nearest hazard");

  a_lo_sel_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_lo_sel_q == {Fields{s2_lo_sel_q[0]}})
  else $error("zq_stat_moments: a low-half select copy disagrees with the others");

  a_fwd_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (s2_fwd1_q -> s3_valid_q) && (s2_fwd2_q -> s4_valid_q) && (s2_fwd3_q -> s5_valid_q) &&
      (s2_fwd4_q -> s6_valid_q))
  else $error("zq_stat_moments: forwarding from an empty stage");

  a_sat_one_side :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s4_valid_q |-> !(|(s4_sat_max_q & s4_sat_min_q)))
  else $error("zq_stat_moments: field saturated at both limits");
`endif

endmodule
