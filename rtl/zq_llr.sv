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
  localparam int unsigned UpperW = DiffW - HalfW;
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
  localparam int unsigned ProductW = LowW + ScaleW;  // both partial products, modulo 2^ProductW
  localparam int unsigned Digits = ScaleW / 2 + 1;  // radix-4 digits of the unsigned scale
  localparam int unsigned Products = 2;  // low, high
  localparam int unsigned SumLowW = ProductW / 2;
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

  typedef struct packed {
    logic negative;
    logic one;
    logic two;
  } digit_t;

  typedef struct packed {
    logic [ProductW-1:0] sum;
    logic [ProductW-1:0] carry;
  } rows_t;

  // Difference split at HalfW across a register: the lower half with its borrow out on top, and
  // the upper half for both borrows, picked in the next stage.
  typedef struct packed {
    logic [UpperW-1:0] upper;
    logic [UpperW-1:0] upper_borrow;
    logic [HalfW:0]    low;
  } split_t;

  function automatic split_t split_difference(logic [DiffW-1:0] a, logic [DiffW-1:0] b);
    split_t split;
    split.upper = a[DiffW-1:HalfW] - b[DiffW-1:HalfW];
    split.upper_borrow = a[DiffW-1:HalfW] + ~b[DiffW-1:HalfW];
    split.low = {1'b0, a[HalfW-1:0]} - {1'b0, b[HalfW-1:0]};
    return split;
  endfunction

  function automatic logic signed [DiffW-1:0] joined(split_t split);
    return {split.low[HalfW] ? split.upper_borrow : split.upper, split.low[HalfW-1:0]};
  endfunction

  // Upper half above the limit's, or equal to it with the lower half above.
  function automatic logic upper_above(logic [UpperW-1:0] upper, logic [UpperW-1:0] limit,
                                       logic low_above);
    return ($signed(upper) > $signed(limit)) || ((upper == limit) && low_above);
  endfunction

  // SCALE DIGITS
  // Radix-4 recoding of the scale, whose top digit reads only the zero extension and is never
  // negative.
  function automatic digit_t scale_digit(logic [ScaleW-1:0] scale, int unsigned k);
    logic [ScaleW+2:0] padded;
    logic [2:0] bits;
    digit_t digit;
    padded = {2'b00, scale, 1'b0};
    bits = padded[2*k+:3];
    digit.negative = bits[2] && !(bits[1] && bits[0]);
    digit.one = bits[1] ^ bits[0];
    digit.two = (bits[2] && !bits[1] && !bits[0]) || (!bits[2] && bits[1] && bits[0]);
    return digit;
  endfunction

  // Digit rows reduced to two by full adders written out, as synthesis builds a sum of many terms
  // as a chain of ripple adders. The correction for a negative row goes into the free low bits of
  // the next row. The top digit has no next row, and its sign is not read.
  function automatic rows_t reduced(logic [ProductW-1:0] multiplicand, digit_t digit[Digits]);
    logic [ProductW-1:0] magnitude;
    logic [ProductW-1:0] row[3*Digits];
    logic negative;
    int unsigned rows;
    rows = Digits;
    for (int unsigned k = 0; k < Digits; k++) begin
      magnitude = digit[k].one ? multiplicand : (digit[k].two ? multiplicand << 1 : '0);
      negative = digit[k].negative && (k + 1 < Digits);
      row[k] = (negative ? ~magnitude : magnitude) << (2 * k);
      if (k > 0) row[k][2*k-2] = digit[k-1].negative;
    end
    for (int unsigned first = 0; rows - first > 2; first += 3) begin
      row[rows] = row[first] ^ row[first+1] ^ row[first+2];
      row[rows+1] = ((row[first] & row[first+1]) | (row[first] & row[first+2]) |
                     (row[first+1] & row[first+2])) << 1;
      rows += 2;
    end
    return '{sum: row[rows-2], carry: row[rows-1]};
  endfunction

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

  if (HighW + ScaleW + 1 > ProductW) begin : g_bad_product
    $error("zq_llr: the high product must fit the width of the low one");
  end

  if (IndexDrop + IndexW > HalfW) begin : g_bad_index
    $error("zq_llr: the table index must lie in the lower half of a difference");
  end

  // STAGE 1: PAIR DIFFERENCES
  // A difference is complete in its lower half only. Its upper half is formed for both borrows
  // out of the lower half, and only the sign and whether it is zero are passed on. Both
  // candidates are kept, else synthesis joins them into one carry chain of 33 bits again.
  logic signed [LlW-1:0] l1_q[ZqStates];
  logic [HalfW:0] low_q[Pairs], rlow_q[Pairs];  // with the borrow out on top
  logic [1:0] upper_zero_q[Pairs], rupper_zero_q[Pairs];  // without and with a borrow
  group_t group1_q;

  logic [HalfW:0] low[Pairs], rlow[Pairs];
  logic [1:0] upper_zero[Pairs], rupper_zero[Pairs];
  logic negative[Pairs];

  for (genvar p = 0; p < Pairs; p++) begin : g_diff
    logic [DiffW-1:0] a, b;
    (* keep *) logic [UpperW-1:0] upper, upper_borrow, rupper, rupper_borrow;

    assign a = DiffW'(l_i[PairA[p]]);
    assign b = DiffW'(l_i[PairB[p]]);
    assign low[p] = {1'b0, a[HalfW-1:0]} - {1'b0, b[HalfW-1:0]};
    assign rlow[p] = {1'b0, b[HalfW-1:0]} - {1'b0, a[HalfW-1:0]};
    assign upper = a[DiffW-1:HalfW] - b[DiffW-1:HalfW];
    assign upper_borrow = a[DiffW-1:HalfW] + ~b[DiffW-1:HalfW];
    assign rupper = b[DiffW-1:HalfW] - a[DiffW-1:HalfW];
    assign rupper_borrow = b[DiffW-1:HalfW] + ~a[DiffW-1:HalfW];

    assign upper_zero[p] = {upper_borrow == '0, upper == '0};
    assign rupper_zero[p] = {rupper_borrow == '0, rupper == '0};
    assign negative[p] = low[p][HalfW] ? upper_borrow[UpperW-1] : upper[UpperW-1];
  end

  // The sign of each difference steers about 50 multiplexers in the next stage. It is held in
  // copies that synthesis must not join, for the distance and for each half of the maximum.
  (* keep *) logic [SignCopies-1:0] negative_q[Pairs];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Pairs; p++) begin
      low_q[p] <= low[p];
      rlow_q[p] <= rlow[p];
      upper_zero_q[p] <= upper_zero[p];
      rupper_zero_q[p] <= rupper_zero[p];
      negative_q[p] <= {SignCopies{negative[p]}};
    end
    l1_q <= l_i;
    group1_q <= group_in;
  end

  // STAGE 2: MAXIMUM AND TABLE LOOKUP
  logic [HalfW-1:0] distance[Pairs];
  logic distance_upper_zero[Pairs];
  logic [IndexW-1:0] index[Pairs];
  logic [CorrW-1:0] table_value[Pairs];
  logic in_table[Pairs];

  for (genvar p = 0; p < Pairs; p++) begin : g_lookup
    assign distance[p] = negative_q[p][0] ? rlow_q[p][HalfW-1:0] : low_q[p][HalfW-1:0];
    assign distance_upper_zero[p] = negative_q[p][1] ? rupper_zero_q[p][rlow_q[p][HalfW]] :
        upper_zero_q[p][low_q[p][HalfW]];
    assign index[p] = distance[p][IndexDrop+:IndexW];
    assign in_table[p] = distance_upper_zero[p] && (distance[p][HalfW-1:IndexDrop+IndexW] == '0);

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

  // The correction reaches the upper half only as a carry, so the add is split at HalfW and
  // synthesis does not ripple through all LlW bits.
  logic signed [LlW-1:0] star[Pairs];

  for (genvar p = 0; p < Pairs; p++) begin : g_star
    zq_split_add #(
        .Width(LlW),
        .LowW (HalfW)
    ) u_add (
        .a_i    (max_q[p]),
        .b_i    (LlW'(corr_q[p])),
        .carry_i(1'b0),
        .sum_o  (star[p])
    );
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Pairs; p++) begin
      star_q[p] <= star[p];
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

  split_t d_raw_q, leak_margin_q;
  logic empty0_q, empty1_q, leak_on_q;
  logic signed [ThresholdW-1:0] threshold_q;
  logic [ScaleW-1:0] scale4_q;

  always_ff @(posedge clk_i) begin
    d_raw_q <= split_difference(DiffW'(group0), DiffW'(group1));
    leak_margin_q <= split_difference(DiffW'(l3_q[2]), DiffW'(star_q[0]));
    empty0_q <= group3_q.empty0;
    empty1_q <= group3_q.empty1;
    leak_on_q <= group3_q.leak_on;
    threshold_q <= group3_q.threshold;
    scale4_q <= group3_q.scale;
  end

  // STAGE 5: CLAMP AND LEAK DECISION
  logic signed [DW-1:0] d_q;
  logic leak5_q;
  logic signed [DiffW-1:0] d_raw;
  logic [DiffW-1:0] threshold;
  logic low_above;
  logic [UpperW-1:0] threshold_upper;
  logic leak_above;

  assign d_raw = joined(d_raw_q);

  // The leak compare works on the halves, so that the pick of the upper half does not come
  // ahead of a compare over the whole word.
  assign threshold = DiffW'(threshold_q);
  assign low_above = leak_margin_q.low[HalfW-1:0] > threshold[HalfW-1:0];
  assign threshold_upper = threshold[DiffW-1:HalfW];
  always_comb begin
    if (leak_margin_q.low[HalfW]) begin
      leak_above = upper_above(leak_margin_q.upper_borrow, threshold_upper, low_above);
    end else begin
      leak_above = upper_above(leak_margin_q.upper, threshold_upper, low_above);
    end
  end

  // The scale is recoded here, a stage ahead of its products, because it is ready long before
  // the difference. The high product reads its own copy of the digits.
  digit_t digit5_q[Digits];
  (* keep *) digit_t digit5_copy_q[Digits];

  always_ff @(posedge clk_i) begin
    if (empty1_q || (!empty0_q && d_raw > DMax)) begin
      d_q <= DW'(DMax);
    end else if (empty0_q || d_raw < DMin) begin
      d_q <= DW'(DMin);
    end else begin
      d_q <= DW'(d_raw);
    end
    leak5_q <= leak_on_q && leak_above;
    for (int unsigned k = 0; k < Digits; k++) begin
      digit5_q[k] <= scale_digit(scale4_q, k);
      digit5_copy_q[k] <= scale_digit(scale4_q, k);
    end
  end

  // STAGE 6: SCALING PARTIAL PRODUCTS
  logic signed [HighW+ScaleW:0] v_high_q;
  logic [LowW+ScaleW-1:0] v_low_q;
  logic leak6_q;

  rows_t reduction[Products];
  logic [ProductW-1:0] product[Products];

  assign reduction[0] = reduced(ProductW'(d_q[LowW-1:0]), digit5_q);
  assign reduction[1] = reduced(ProductW'($signed(d_q[DW-1:LowW])), digit5_copy_q);

  // The last add is split in two, so that synthesis does not build it as one ripple chain.
  for (genvar p = 0; p < Products; p++) begin : g_product
    zq_split_add #(
        .Width(ProductW),
        .LowW (SumLowW)
    ) u_add (
        .a_i    (reduction[p].sum),
        .b_i    (reduction[p].carry),
        .carry_i(1'b0),
        .sum_o  (product[p])
    );
  end

  always_ff @(posedge clk_i) begin
    v_low_q  <= product[0];
    v_high_q <= product[1];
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

`ifndef SYNTHESIS
  // ASSERTIONS
  // The pipeline has no reset, so unknown operands are passed over.
  for (genvar p = 0; p < Pairs; p++) begin : g_check_pair
    logic signed [DiffW-1:0] whole, rwhole;
    logic split_right;

    assign whole = DiffW'(l_i[PairA[p]]) - DiffW'(l_i[PairB[p]]);
    assign rwhole = DiffW'(l_i[PairB[p]]) - DiffW'(l_i[PairA[p]]);
    assign split_right = (negative[p] == whole[DiffW-1]) &&
        (upper_zero[p][low[p][HalfW]] == (whole[DiffW-1:HalfW] == '0)) &&
        (rupper_zero[p][rlow[p][HalfW]] == (rwhole[DiffW-1:HalfW] == '0)) &&
        (low[p][HalfW-1:0] == whole[HalfW-1:0]) && (rlow[p][HalfW-1:0] == rwhole[HalfW-1:0]);

    a_split_pair :
    assert property (@(posedge clk_i) !$isunknown(whole) |-> split_right)
    else $error("zq_llr: split difference of pair %0d disagrees with the whole one", p);
  end

  for (genvar p = 0; p < Pairs; p++) begin : g_check_star
    logic signed [LlW-1:0] whole;

    assign whole = max_q[p] + LlW'($signed({1'b0, corr_q[p]}));

    a_split_star :
    assert property (@(posedge clk_i) !$isunknown(whole) |-> star[p] == whole)
    else $error("zq_llr: split max-star of pair %0d disagrees with the whole one", p);
  end

  logic signed [DiffW-1:0] d_whole, leak_whole;
  logic leak_hit;

  assign d_whole = DiffW'(group0) - DiffW'(group1);
  assign leak_whole = DiffW'(l3_q[2]) - DiffW'(star_q[0]);
  assign leak_hit = leak_whole > DiffW'(group3_q.threshold);

  a_split_group :
  assert property (@(posedge clk_i) !$isunknown(d_whole) |=> d_raw == $past(d_whole))
  else $error("zq_llr: split group difference disagrees with the whole one");

  a_split_leak :
  assert property (@(posedge clk_i) !$isunknown(leak_hit) |=> leak_above == $past(leak_hit))
  else $error("zq_llr: split leak compare disagrees with the whole one");

  // The checks read the scale back from the digits, as a separate register of it would start
  // apart from them under a random start state.
  function automatic logic signed [ScaleW+3:0] digits_value(digit_t digit[Digits]);
    logic signed [ScaleW+3:0] value;
    logic signed [ScaleW+3:0] magnitude;
    value = '0;
    for (int unsigned k = 0; k < Digits; k++) begin
      magnitude = digit[k].one ? 1 : (digit[k].two ? 2 : 0);
      value += ((digit[k].negative && (k + 1 < Digits)) ? -magnitude : magnitude) <<< (2 * k);
    end
    return value;
  endfunction

  logic signed [ScaleW+3:0] scale_wide, scale_back, scale_copy;
  logic [ProductW-1:0] low_whole;
  logic signed [ProductW-1:0] high_whole;

  assign scale_wide = (ScaleW + 4)'(scale4_q);
  assign scale_back = digits_value(digit5_q);
  assign scale_copy = digits_value(digit5_copy_q);
  assign low_whole  = ProductW'(d_q[LowW-1:0]) * ProductW'(scale_back);
  assign high_whole = $signed(d_q[DW-1:LowW]) * scale_copy;

  a_scale_digits :
  assert property (@(posedge clk_i) !$isunknown(scale_wide) |=> scale_back == $past(scale_wide))
  else $error("zq_llr: scale digits disagree with the scale");

  a_scale_copy :
  assert property (@(posedge clk_i) !$isunknown(scale_wide) |=> scale_copy == $past(scale_wide))
  else $error("zq_llr: copied scale digits disagree with the scale");

  a_scaled_low :
  assert property (@(posedge clk_i) !$isunknown(low_whole) |=> v_low_q == $past(low_whole))
  else $error("zq_llr: low product from the scale digits disagrees with the plain one");

  a_scaled_high :
  assert property (@(posedge clk_i) !$isunknown(high_whole) |=> v_high_q == $past(high_whole))
  else $error("zq_llr: high product from the scale digits disagrees with the plain one");
`endif

endmodule
