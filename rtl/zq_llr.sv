// Bit LLR, hard decision and leak flag from the state log-likelihoods, eight register stages.
module zq_llr
  import zq_pkg::*;
#(
    localparam int unsigned LlW = 32
) (
    input  logic                     clk_i,
    input  logic signed    [LlW-1:0] l_i   [ZqStates],
    input  zq_chan_param_t           chan_i,
    output zq_llr_t                  llr_o,
    output logic                     hard_o,
    output logic                     leak_o
);

  localparam int unsigned Pairs = 3;
  localparam int unsigned Sources = 6;  // l0, l1, l2, then max-star of pairs 01, 02, 12
  localparam int unsigned DiffW = LlW + 1;
  localparam int unsigned HalfW = LlW / 2;
  localparam int unsigned SignCopies = 4;
  localparam int unsigned SelectCopies = 4;
  localparam int unsigned SelectW = LlW / SelectCopies;
  localparam int unsigned IndexW = 9;
  localparam int unsigned IndexDrop = 4;
  localparam int unsigned CorrW = 10;
  localparam int unsigned DW = 23;
  localparam int unsigned ScaleW = 10;
  localparam int unsigned ThresholdShift = 6;  // leak_threshold LSB 2^-4 nat against l LSB 2^-10
  localparam int unsigned ThresholdW = 12 + ThresholdShift;
  localparam int unsigned LowW = 12;  // low, unsigned part of D
  localparam int unsigned HighW = DW - LowW;  // high, signed part of D
  localparam int unsigned VW = DW + ScaleW;
  localparam int unsigned LlrDrop = 14;  // the last bit of the rounding shift goes after the add
  localparam int unsigned RoundW = VW - LlrDrop + 1;

  localparam logic signed [DiffW-1:0] DMax = DiffW'((33'sd1 <<< (DW - 1)) - 1);
  localparam logic signed [DiffW-1:0] DMin = -DMax;
  localparam logic signed [RoundW-1:0] LlrMax = RoundW'(ZqLlrMax);
  localparam logic signed [RoundW-1:0] LlrMin = RoundW'(ZqLlrMin);

  localparam int unsigned PairA[Pairs] = '{0, 0, 1};
  localparam int unsigned PairB[Pairs] = '{1, 2, 2};

  typedef struct packed {
    logic [Sources-1:0]           select0;
    logic [Sources-1:0]           select1;
    logic                         empty0;
    logic                         empty1;
    logic                         leak_on;
    logic signed [ThresholdW-1:0] threshold;
    logic [ScaleW-1:0]            scale;
  } group_t;

  // GROUPING
  // A group of one state takes its l, a group of two the max-star of the pair. A group of three
  // leaves the other group empty, so its value is never used.
  function automatic logic [Sources-1:0] group_select(logic [ZqStates-1:0] members);
    unique case (members)
      3'b001:  return 6'b000001;
      3'b010:  return 6'b000010;
      3'b100:  return 6'b000100;
      3'b011:  return 6'b001000;
      3'b101:  return 6'b010000;
      3'b110:  return 6'b100000;
      default: return 6'b000000;
    endcase
  endfunction

  logic [ZqStates-1:0] used, members0, members1;
  group_t group_in;

  assign used = chan_i.three_states ? 3'b111 : 3'b011;
  assign members0 = used & ~chan_i.bit_value;
  assign members1 = used & chan_i.bit_value;

  always_comb begin
    group_in.select0 = group_select(members0);
    group_in.select1 = group_select(members1);
    group_in.empty0 = (members0 == '0);
    group_in.empty1 = (members1 == '0);
    group_in.leak_on = chan_i.three_states & chan_i.leak_enable;
    group_in.threshold = ThresholdW'(chan_i.leak_threshold) <<< ThresholdShift;
    group_in.scale = chan_i.llr_scale;
  end

  // STAGE 1: PAIR DIFFERENCES
  logic signed [LlW-1:0] l1_q[ZqStates];
  logic signed [DiffW-1:0] diff_q[Pairs], rdiff_q[Pairs];
  group_t group1_q;

  logic signed [DiffW-1:0] diff[Pairs];

  for (genvar p = 0; p < Pairs; p++) begin : g_diff
    assign diff[p] = DiffW'(l_i[PairA[p]]) - DiffW'(l_i[PairB[p]]);
  end

  // The sign of each difference steers about 65 multiplexers in the next stage. It is held in
  // copies that synthesis must not join, each for half a word of the distance or the maximum.
  (* keep *) logic [SignCopies-1:0] negative_q[Pairs];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Pairs; p++) begin
      diff_q[p] <= diff[p];
      rdiff_q[p] <= DiffW'(l_i[PairB[p]]) - DiffW'(l_i[PairA[p]]);
      negative_q[p] <= {SignCopies{diff[p][DiffW-1]}};
    end
    l1_q <= l_i;
    group1_q <= group_in;
  end

  // STAGE 2: MAXIMUM AND TABLE LOOKUP
  logic [DiffW-1:0] distance[Pairs];
  logic [IndexW-1:0] index[Pairs];
  logic [CorrW-1:0] table_value[Pairs];
  logic in_table[Pairs];

  for (genvar p = 0; p < Pairs; p++) begin : g_lookup
    assign distance[p][DiffW-1:HalfW] = negative_q[p][1] ? rdiff_q[p][DiffW-1:HalfW] :
        diff_q[p][DiffW-1:HalfW];
    assign distance[p][HalfW-1:0] = negative_q[p][0] ? rdiff_q[p][HalfW-1:0] : diff_q[p][HalfW-1:0];
    assign index[p] = distance[p][IndexDrop+:IndexW];
    assign in_table[p] = (distance[p][DiffW-1:IndexDrop+IndexW] == '0);

    zq_maxstar_table u_table (
        .index_i(index[p]),
        .value_o(table_value[p])
    );
  end

  logic signed [LlW-1:0] l2_q[ZqStates], max_q[Pairs];
  logic [CorrW-1:0] corr_q[Pairs];
  group_t group2_q;

  // Ties keep the lower state, as the value is the same either way.
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Pairs; p++) begin
      max_q[p][LlW-1:HalfW] <= negative_q[p][3] ? l1_q[PairB[p]][LlW-1:HalfW] :
          l1_q[PairA[p]][LlW-1:HalfW];
      max_q[p][HalfW-1:0] <= negative_q[p][2] ? l1_q[PairB[p]][HalfW-1:0] : l1_q[PairA[p]][HalfW-1:0];
      corr_q[p] <= in_table[p] ? table_value[p] : '0;
    end
    l2_q <= l1_q;
    group2_q <= group1_q;
  end

  // STAGE 3: MAX-STAR
  logic signed [LlW-1:0] l3_q[ZqStates], star_q[Pairs];
  group_t group3_q;

  // The group selects steer a whole word each in the next stage, ahead of its difference. They
  // are held in copies that synthesis must not join, each for a quarter of the word, and the
  // first quarter reads group3_q.
  (* keep *) logic [Sources-1:0] select0_q[1:SelectCopies-1];
  (* keep *) logic [Sources-1:0] select1_q[1:SelectCopies-1];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Pairs; p++) begin
      star_q[p] <= max_q[p] + LlW'($signed({1'b0, corr_q[p]}));
    end
    for (int c = 1; c < SelectCopies; c++) begin
      select0_q[c] <= group2_q.select0;
      select1_q[c] <= group2_q.select1;
    end
    l3_q <= l2_q;
    group3_q <= group2_q;
  end

  // STAGE 4: GROUP DIFFERENCE AND LEAK MARGIN
  logic signed [LlW-1:0] source[Sources];
  logic signed [LlW-1:0] group0, group1;
  logic [Sources-1:0] select0[SelectCopies], select1[SelectCopies];

  assign select0[0] = group3_q.select0;
  assign select1[0] = group3_q.select1;

  for (genvar c = 1; c < SelectCopies; c++) begin : g_select
    assign select0[c] = select0_q[c];
    assign select1[c] = select1_q[c];
  end

  assign source[0] = l3_q[0];
  assign source[1] = l3_q[1];
  assign source[2] = l3_q[2];
  assign source[3] = star_q[0];
  assign source[4] = star_q[1];
  assign source[5] = star_q[2];

  always_comb begin
    group0 = '0;
    group1 = '0;
    for (int s = 0; s < Sources; s++) begin
      for (int c = 0; c < SelectCopies; c++) begin
        group0[c*SelectW+:SelectW] |= source[s][c*SelectW+:SelectW] & {SelectW{select0[c][s]}};
        group1[c*SelectW+:SelectW] |= source[s][c*SelectW+:SelectW] & {SelectW{select1[c][s]}};
      end
    end
  end

  logic signed [DiffW-1:0] d_raw_q, leak_margin_q;
  logic empty0_q, empty1_q, leak_on_q;
  logic signed [ThresholdW-1:0] threshold_q;
  logic [ScaleW-1:0] scale4_q;

  always_ff @(posedge clk_i) begin
    d_raw_q <= DiffW'(group0) - DiffW'(group1);
    leak_margin_q <= DiffW'(l3_q[2]) - DiffW'(star_q[0]);
    empty0_q <= group3_q.empty0;
    empty1_q <= group3_q.empty1;
    leak_on_q <= group3_q.leak_on;
    threshold_q <= group3_q.threshold;
    scale4_q <= group3_q.scale;
  end

  // STAGE 5: CLAMP AND LEAK DECISION
  logic signed [DW-1:0] d_q;
  logic leak5_q;
  logic [ScaleW-1:0] scale5_q;

  // The high product reads a copy of the scale that synthesis must not join with scale5_q, so
  // that the two products do not share one set of Booth digits.
  (* keep *) logic [ScaleW-1:0] scale5_copy_q;

  always_ff @(posedge clk_i) begin
    if (empty1_q || (!empty0_q && d_raw_q > DMax)) begin
      d_q <= DW'(DMax);
    end else if (empty0_q || d_raw_q < DMin) begin
      d_q <= DW'(DMin);
    end else begin
      d_q <= DW'(d_raw_q);
    end
    leak5_q <= leak_on_q && (leak_margin_q > DiffW'(threshold_q));
    scale5_q <= scale4_q;
    scale5_copy_q <= scale4_q;
  end

  // STAGE 6: SCALING PARTIAL PRODUCTS
  logic signed [HighW+ScaleW:0] v_high_q;
  logic [LowW+ScaleW-1:0] v_low_q;
  logic leak6_q;

  always_ff @(posedge clk_i) begin
    v_high_q <= $signed(d_q[DW-1:LowW]) * $signed({1'b0, scale5_copy_q});
    v_low_q  <= d_q[LowW-1:0] * scale5_q;
    leak6_q  <= leak5_q;
  end

  // STAGE 7: SCALED DIFFERENCE
  logic signed [VW-1:0] v_q;
  logic leak7_q;

  always_ff @(posedge clk_i) begin
    v_q <= (VW'(v_high_q) <<< LowW) + VW'($signed({1'b0, v_low_q}));
    leak7_q <= leak6_q;
  end

  // STAGE 8: ROUND AND SATURATE
  // (v + 2^14) >>> 15 is computed as ((v >>> 14) + 1) >>> 1, which is exact and needs only an
  // increment.
  logic signed [RoundW-1:0] rounded;
  zq_llr_t llr_q;
  logic hard_q, leak_q;

  assign rounded = (RoundW'(v_q >>> LlrDrop) + RoundW'(1)) >>> 1;

  always_ff @(posedge clk_i) begin
    if (rounded > LlrMax) begin
      llr_q <= ZqLlrMax;
    end else if (rounded < LlrMin) begin
      llr_q <= ZqLlrMin;
    end else begin
      llr_q <= ZqLlrW'(rounded);
    end
    hard_q <= rounded < 0;
    leak_q <= leak7_q;
  end

  assign llr_o  = llr_q;
  assign hard_o = hard_q;
  assign leak_o = leak_q;

endmodule
