// Log-likelihood of one state for an IQ point, nine register stages.
module zq_likelihood
  import zq_pkg::*;
#(
    localparam int unsigned LlW = 32
) (
    input  logic                      clk_i,
    input  zq_sample_t                i_i,
    input  zq_sample_t                q_i,
    input  zq_state_param_t           param_i,
    output logic signed     [LlW-1:0] l_o
);

  localparam int unsigned MantW = 16;
  localparam int unsigned DiffW = ZqSampleW + 1;  // d1, d2
  localparam int unsigned LowW = 8;  // low, unsigned part of m and of d
  localparam int unsigned FactorW = DiffW - LowW;  // either part as a signed factor
  localparam int unsigned PieceW = 2 * FactorW;
  localparam int unsigned Pieces = 4;
  localparam int unsigned RawW = 35;  // y_raw plus rounding, one guard bit
  localparam int unsigned RawTerms = 2 * Pieces + 1;
  localparam int unsigned RawCut1 = 12;  // y_raw is summed in three columns
  localparam int unsigned RawCut2 = 24;
  localparam int unsigned GuardW = 4;  // carries out of a column of up to nine terms
  localparam int unsigned YW = 28;
  localparam int unsigned YLowW = 9;  // y = high * 2^18 + mid * 2^9 + low
  localparam int unsigned YMidW = 9;
  localparam int unsigned YHighW = YW - YLowW - YMidW;
  localparam int unsigned DiagW = 2 * YHighW - 1 + 2 * YMidW + 2 * YLowW;
  localparam int unsigned CrossW = YHighW + YMidW;
  localparam int unsigned Crosses = 3;
  localparam int unsigned SquareW = 57;  // y1^2 + y2^2, one guard bit
  localparam int unsigned SquareTerms = 8;
  localparam int unsigned QHalfDrop = 23;
  localparam int unsigned QHalfCut = QHalfDrop + 15;  // q_half is summed in two columns
  localparam int unsigned KW = 20;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned WideW = LlW + 3;
  localparam int unsigned WideCut = QHalfCut - QHalfDrop;

  localparam int unsigned PieceShift[Pieces] = '{0, LowW, LowW, 2 * LowW};

  localparam logic signed [RawW-1:0] YMax = RawW'((64'sd1 <<< (YW - 1)) - 1);
  localparam logic signed [RawW-1:0] YMin = -RawW'(64'sd1 <<< (YW - 1));
  localparam logic signed [WideW-1:0] LlMin = -(35'sd1 <<< (LlW - 1));

  // Channel fields share the entry and are decoded elsewhere.
  logic unused_fields;
  assign unused_fields = ^{param_i.field_a, param_i.field_b};

  // STAGE 1: DISTANCE FROM THE MEAN
  // m and d are each split into a signed high and an unsigned low part, so that every product is
  // at most 8 x 9. Every piece reads its own copy of both parts, which synthesis must not join with
  // the others, so that no register drives more than one piece.
  localparam int unsigned Products = 3;  // m11 d1, m21 d2, m22 d2
  localparam int unsigned MPartW = MantW - LowW;

  logic signed [DiffW-1:0] d1, d2;
  logic signed [MantW-1:0] m[Products];
  logic signed [DiffW-1:0] d[Products];
  logic [ShiftW-1:0] shift1_q;
  logic signed [KW-1:0] k1_q;
  logic signed [RawW-1:0] rnd1_q;

  assign d1 = DiffW'(i_i) - DiffW'(param_i.mu_i);
  assign d2 = DiffW'(q_i) - DiffW'(param_i.mu_q);
  assign m  = '{param_i.m11, param_i.m21, param_i.m22};
  assign d  = '{d1, d2, d2};

  // Bit 1 of the piece index takes the high part of m, bit 0 the high part of d. Pieces 0 and 2
  // read the low d copies, pieces 1 and 3 the high ones.
  (* keep *) logic [MPartW-1:0] m1_q[Products][Pieces];
  (* keep *) logic [FactorW-1:0] d_high1_q[Products][2];
  (* keep *) logic [LowW-1:0] d_low1_q[Products][2];

  always_ff @(posedge clk_i) begin
    for (int product = 0; product < Products; product++) begin
      for (int n = 0; n < Pieces; n++) begin
        m1_q[product][n] <= n[1] ? m[product][MantW-1:LowW] : m[product][LowW-1:0];
      end
      for (int k = 0; k < 2; k++) begin
        d_high1_q[product][k] <= d[product][DiffW-1:LowW];
        d_low1_q[product][k]  <= d[product][LowW-1:0];
      end
    end
    shift1_q <= param_i.shift;
    k1_q <= param_i.k;
    rnd1_q <= (param_i.shift == '0) ? '0 : RawW'(1) << (param_i.shift - 1'b1);
  end

  // STAGE 2: PARTIAL PRODUCTS
  // Each piece is a row product with one row for each bit of the m part. The top row of a high m
  // part has negative weight.
  logic signed [PieceW-1:0] p11_q[Pieces], p21_q[Pieces], p22_q[Pieces];
  logic [ShiftW-1:0] shift2_q;
  logic signed [KW-1:0] k2_q;
  logic signed [RawW-1:0] rnd2_q;

  if (MPartW > ZqRowsMaxW || PieceW > ZqRowProductW) begin : g_bad_piece_width
    $error("zq_likelihood: a piece does not fit the row product");
  end

  // d enters sign-extended from its high part, or as an unsigned low part.
  logic signed [PieceW-1:0] d_ext[Products][Pieces];

  always_comb begin
    for (int product = 0; product < Products; product++) begin
      for (int n = 0; n < Pieces; n++) begin
        d_ext[product][n] = n[0] ? PieceW'($signed(d_high1_q[product][n/2])) :
            PieceW'(d_low1_q[product][n/2]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < Pieces; n++) begin
      p11_q[n] <= PieceW'(row_product(m1_q[0][n], MPartW, n[1], d_ext[0][n]));
      p21_q[n] <= PieceW'(row_product(m1_q[1][n], MPartW, n[1], d_ext[1][n]));
      p22_q[n] <= PieceW'(row_product(m1_q[2][n], MPartW, n[1], d_ext[2][n]));
    end
    shift2_q <= shift1_q;
    k2_q <= k1_q;
    rnd2_q <= rnd1_q;
  end

  // STAGE 3: Y_RAW IN COLUMNS
  // Each column is summed on its own and hands its carries to the next stage.
  localparam int unsigned LowColW = RawCut1 + GuardW;
  localparam int unsigned MidColW = RawCut2 - RawCut1 + GuardW;
  localparam int unsigned HighColW = RawW - RawCut2;

  logic [RawW-1:0] raw1_terms[RawTerms], raw2_terms[RawTerms];

  always_comb begin
    for (int n = 0; n < Pieces; n++) begin
      raw1_terms[n] = RawW'(p11_q[n]) << PieceShift[n];
      raw1_terms[Pieces+n] = RawW'(p21_q[n]) << PieceShift[n];
      raw2_terms[n] = RawW'(p22_q[n]) << PieceShift[n];
      raw2_terms[Pieces+n] = '0;
    end
    raw1_terms[2*Pieces] = rnd2_q;
    raw2_terms[2*Pieces] = rnd2_q;
  end

  typedef struct packed {
    logic [HighColW-1:0] high;
    logic [MidColW-1:0]  mid;
    logic [LowColW-1:0]  low;
  } raw_columns_t;

  function automatic raw_columns_t raw_columns(logic [RawW-1:0] terms[RawTerms]);
    raw_columns_t sum;
    sum = '0;
    for (int n = 0; n < RawTerms; n++) begin
      sum.low += LowColW'(terms[n][RawCut1-1:0]);
      sum.mid += MidColW'(terms[n][RawCut2-1:RawCut1]);
      sum.high += terms[n][RawW-1:RawCut2];
    end
    return sum;
  endfunction

  raw_columns_t raw1_q, raw2_q;
  logic [ShiftW-1:0] shift3_q;
  logic signed [KW-1:0] k3_q;

  always_ff @(posedge clk_i) begin
    raw1_q <= raw_columns(raw1_terms);
    raw2_q <= raw_columns(raw2_terms);
    shift3_q <= shift2_q;
    k3_q <= k2_q;
  end

  // STAGE 4: Y_RAW PLUS ROUNDING
  logic signed [RawW-1:0] y1_raw_q, y2_raw_q;
  logic [ShiftW-1:0] shift4_q;
  logic signed [KW-1:0] k4_q;

  function automatic logic signed [RawW-1:0] join_columns(raw_columns_t sum);
    logic [ MidColW-1:0] mid;
    logic [HighColW-1:0] high;
    mid  = sum.mid + MidColW'(sum.low[LowColW-1:RawCut1]);
    high = sum.high + HighColW'(mid[MidColW-1:RawCut2-RawCut1]);
    return {high, mid[RawCut2-RawCut1-1:0], sum.low[RawCut1-1:0]};
  endfunction

  always_ff @(posedge clk_i) begin
    y1_raw_q <= join_columns(raw1_q);
    y2_raw_q <= join_columns(raw2_q);
    shift4_q <= shift3_q;
    k4_q <= k3_q;
  end

  // STAGE 5: SHIFT AND SATURATE
  logic signed [YW-1:0] y1_q, y2_q;
  logic signed [KW-1:0] k5_q;

  function automatic logic signed [YW-1:0] scale_y(logic signed [RawW-1:0] raw,
                                                   logic [ShiftW-1:0] shift);
    logic signed [RawW-1:0] shifted;
    shifted = raw >>> shift;
    if (shifted > YMax) return YW'(YMax);
    if (shifted < YMin) return YW'(YMin);
    return YW'(shifted);
  endfunction

  logic signed [YW-1:0] y1, y2;

  assign y1 = scale_y(y1_raw_q, shift4_q);
  assign y2 = scale_y(y2_raw_q, shift4_q);

  // Each cross product reads a copy of y of its own, and the squares take their rows from one
  // more copy, none of which synthesis may join with the others, to keep the load on each
  // register low.
  (* keep *) logic signed [YW-1:0] y1_rows_q, y2_rows_q;
  (* keep *) logic signed [YW-1:0] y1_cross_q[Crosses], y2_cross_q[Crosses];

  always_ff @(posedge clk_i) begin
    y1_q <= y1;
    y2_q <= y2;
    y1_rows_q <= y1;
    y2_rows_q <= y2;
    for (int n = 0; n < Crosses; n++) begin
      y1_cross_q[n] <= y1;
      y2_cross_q[n] <= y2;
    end
    k5_q <= k4_q;
  end

  // STAGE 6: SQUARE PARTIAL PRODUCTS
  // y^2 = high^2 * 2^36 + mid^2 * 2^18 + low^2 + 2 * (high * mid * 2^27 + high * low * 2^18
  // + mid * low * 2^9). The three squares do not overlap and are kept as one word.
  typedef struct packed {
    logic [DiagW-1:0]         diag;
    logic [CrossW-1:0]        mid_low;
    logic signed [CrossW-1:0] high_low;
    logic signed [CrossW-1:0] high_mid;
  } square_parts_t;

  // Each product is a row product with one row for each bit of the first factor, as in stage 2.
  // Unsigned parts enter with a zero sign bit, so their top row is empty.
  localparam int unsigned FactorMaxW = YHighW;

  if (FactorMaxW > ZqRowsMaxW || 2 * FactorMaxW > ZqRowProductW) begin : g_bad_square_width
    $error("zq_likelihood: a square part does not fit the row product");
  end

  typedef logic signed [FactorMaxW-1:0] factor_t;

  typedef enum logic [1:0] {
    PartLow,
    PartMid,
    PartHigh
  } y_part_e;

  function automatic factor_t y_part(logic signed [YW-1:0] y, y_part_e part);
    case (part)
      PartHigh: return y[YW-1:YMidW+YLowW];
      PartMid:  return $signed(FactorMaxW'(y[YMidW+YLowW-1:YLowW]));
      default:  return $signed(FactorMaxW'(y[YLowW-1:0]));
    endcase
  endfunction

  function automatic square_parts_t square_parts(
      logic signed [YW-1:0] y, logic signed [YW-1:0] rows, logic signed [YW-1:0] copy[Crosses]);
    square_parts_t parts;
    parts.diag = {
      (2 * YHighW - 1)'(row_product(y_part(rows, PartHigh), FactorMaxW, 1'b1, y_part(y, PartHigh))),
      (2 * YMidW)'(row_product(y_part(rows, PartMid), FactorMaxW, 1'b1, y_part(y, PartMid))),
      (2 * YLowW)'(row_product(y_part(rows, PartLow), FactorMaxW, 1'b1, y_part(y, PartLow)))
    };
    parts.mid_low =
        CrossW'(row_product(y_part(copy[0], PartLow), FactorMaxW, 1'b1, y_part(copy[0], PartMid)));
    parts.high_low =
        CrossW'(row_product(y_part(copy[1], PartLow), FactorMaxW, 1'b1, y_part(copy[1], PartHigh)));
    parts.high_mid =
        CrossW'(row_product(y_part(copy[2], PartMid), FactorMaxW, 1'b1, y_part(copy[2], PartHigh)));
    return parts;
  endfunction

  square_parts_t sq1_q, sq2_q;
  logic signed [KW-1:0] k6_q;

  always_ff @(posedge clk_i) begin
    sq1_q <= square_parts(y1_q, y1_rows_q, y1_cross_q);
    sq2_q <= square_parts(y2_q, y2_rows_q, y2_cross_q);
    k6_q  <= k5_q;
  end

  // STAGE 7: SUM OF SQUARES IN COLUMNS
  // Below 2^23 only the carry is kept, with the rounding term.
  localparam int unsigned QLowW = QHalfCut - QHalfDrop + GuardW;
  localparam int unsigned QHighW = WideW - WideCut;
  localparam int unsigned RoundColW = QHalfDrop + GuardW;

  logic [SquareW-1:0] square_terms[SquareTerms];

  always_comb begin
    square_terms[0] = SquareW'(sq1_q.diag);
    square_terms[1] = SquareW'(sq1_q.mid_low) << (YLowW + 1);
    square_terms[2] = SquareW'(sq1_q.high_low) << (YMidW + YLowW + 1);
    square_terms[3] = SquareW'(sq1_q.high_mid) << (YMidW + 2 * YLowW + 1);
    square_terms[4] = SquareW'(sq2_q.diag);
    square_terms[5] = SquareW'(sq2_q.mid_low) << (YLowW + 1);
    square_terms[6] = SquareW'(sq2_q.high_low) << (YMidW + YLowW + 1);
    square_terms[7] = SquareW'(sq2_q.high_mid) << (YMidW + 2 * YLowW + 1);
  end

  logic [RoundColW-1:0] q_round;
  logic [QLowW-1:0] q_low;
  logic [QHighW-1:0] q_high;

  always_comb begin
    q_round = RoundColW'(1) << (QHalfDrop - 1);
    q_low   = '0;
    q_high  = '0;
    for (int n = 0; n < SquareTerms; n++) begin
      q_round += RoundColW'(square_terms[n][QHalfDrop-1:0]);
      q_low += QLowW'(square_terms[n][QHalfCut-1:QHalfDrop]);
      q_high += QHighW'($signed(square_terms[n][SquareW-1:QHalfCut]));
    end
  end

  logic [GuardW-1:0] q_carry_q;
  logic [QLowW-1:0] q_low_q;
  logic [QHighW-1:0] q_high_q;
  logic signed [KW-1:0] k7_q;

  always_ff @(posedge clk_i) begin
    q_carry_q <= q_round[RoundColW-1:QHalfDrop];
    q_low_q <= q_low;
    q_high_q <= q_high;
    k7_q <= k6_q;
  end

  // STAGE 8: LIKELIHOOD IN COLUMNS
  // q_half = q_high * 2^15 + q_low + q_carry. The low column of k - q_half carries a bias of
  // 2^18, taken off the high column, so that its carry into the high column is never negative.
  localparam logic [QLowW-1:0] LowBias = QLowW'(1) << (QLowW - 1);

  logic [ QLowW-1:0] l_low_q;
  logic [QHighW-1:0] l_high_q;

  always_ff @(posedge clk_i) begin
    l_low_q  <= QLowW'(k7_q[WideCut-1:0]) - q_low_q - QLowW'(q_carry_q) + LowBias;
    l_high_q <= QHighW'(k7_q >>> WideCut) - q_high_q - QHighW'(LowBias >> WideCut);
  end

  // STAGE 9: LIKELIHOOD
  logic signed [WideW-1:0] l_wide;
  logic signed [  LlW-1:0] l_q;

  assign l_wide = {l_high_q + QHighW'(l_low_q[QLowW-1:WideCut]), l_low_q[WideCut-1:0]};

  always_ff @(posedge clk_i) begin
    l_q <= (l_wide < LlMin) ? LlW'(LlMin) : LlW'(l_wide);
  end

  assign l_o = l_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // The pipeline has no reset and no valid, so unknown operands are passed over. A random start
  // state leaves registers and their copies apart, and later stages holding values that no input
  // gives, so each check starts where the copies agree and follows the values it starts from
  // down the stages.
  localparam int unsigned Stages = 9;

  // Copies load from the same inputs as their originals. The whole m and d of each product are
  // joined again from pieces 0 and 3.
  logic m_copies_equal;
  logic y_copies_equal;
  logic copied_known;
  logic signed [MantW-1:0] m11_q, m21_q, m22_q;
  logic signed [DiffW-1:0] d1_q, d2_q;

  always_comb begin
    m_copies_equal = 1'b1;
    for (int product = 0; product < Products; product++) begin
      m_copies_equal &= (m1_q[product][0] == m1_q[product][1]) &&
          (m1_q[product][2] == m1_q[product][3]) &&
          (d_high1_q[product][0] == d_high1_q[product][1]) &&
          (d_low1_q[product][0] == d_low1_q[product][1]);
    end
    m_copies_equal &= (d_high1_q[1][0] == d_high1_q[2][0]) && (d_low1_q[1][0] == d_low1_q[2][0]);
  end

  assign m11_q = {m1_q[0][3], m1_q[0][0]};
  assign m21_q = {m1_q[1][3], m1_q[1][0]};
  assign m22_q = {m1_q[2][3], m1_q[2][0]};
  assign d1_q = {d_high1_q[0][0], d_low1_q[0][0]};
  assign d2_q = {d_high1_q[1][0], d_low1_q[1][0]};
  assign copied_known = !$isunknown(
      {param_i.m11, param_i.m21, param_i.m22, i_i, q_i, param_i.mu_i, param_i.mu_q}
  );

  always_comb begin
    y_copies_equal = 1'b1;
    for (int n = 0; n < Crosses; n++) begin
      y_copies_equal &= (y1_cross_q[n] == y1_q) && (y2_cross_q[n] == y2_q);
    end
    y_copies_equal &= (y1_rows_q == y1_q) && (y2_rows_q == y2_q);
  end

  a_m_copies :
  assert property (@(posedge clk_i) copied_known |=> m_copies_equal)
  else $error("zq_likelihood: copies of m or d2 disagree with the originals");

  a_y_copies :
  assert property (@(posedge clk_i) !$isunknown({y1, y2}) |=> y_copies_equal)
  else $error("zq_likelihood: copies of y disagree with the originals");

  // y_raw from the pieces and column sums against the whole products of stage 1
  logic signed [RawW-1:0] y1_whole, y2_whole;
  logic y_whole_start;

  assign y1_whole = RawW'(m11_q) * RawW'(d1_q) + RawW'(m21_q) * RawW'(d2_q) + rnd1_q;
  assign y2_whole = RawW'(m22_q) * RawW'(d2_q) + rnd1_q;
  assign y_whole_start = m_copies_equal && !$isunknown({y1_whole, y2_whole});

  a_y1_columns :
  assert property (@(posedge clk_i) y_whole_start |-> ##3 y1_raw_q == $past(y1_whole, 3))
  else $error("zq_likelihood: y1_raw from the column sums disagrees with the whole products");

  a_y2_columns :
  assert property (@(posedge clk_i) y_whole_start |-> ##3 y2_raw_q == $past(y2_whole, 3))
  else $error("zq_likelihood: y2_raw from the column sums disagrees with the whole product");

  // y saturates only when the shifted value is out of range, and then to the near end.
  logic signed [RawW-1:0] y1_shifted, y2_shifted;
  logic y1_right, y2_right;

  assign y1_shifted = y1_raw_q >>> shift4_q;
  assign y2_shifted = y2_raw_q >>> shift4_q;
  assign y1_right = (RawW'(y1) == y1_shifted) || ((y1_shifted > YMax) && (RawW'(y1) == YMax)) ||
      ((y1_shifted < YMin) && (RawW'(y1) == YMin));
  assign y2_right = (RawW'(y2) == y2_shifted) || ((y2_shifted > YMax) && (RawW'(y2) == YMax)) ||
      ((y2_shifted < YMin) && (RawW'(y2) == YMin));

  a_y_saturation :
  assert property (@(posedge clk_i) !$isunknown({y1_shifted, y2_shifted}) |-> y1_right && y2_right)
  else $error("zq_likelihood: y saturated inside its range, or not to the near end");

  // From y on, the square parts, the columns of q_half and of k - q_half against the whole
  // values taken from y and k at stage 5
  logic [SquareW-1:0] square_whole;
  logic [SquareW-1:0] square_sum;
  logic [WideW-1:0] q_half_whole;
  logic [WideW-1:0] q_half_columns;
  logic signed [WideW-1:0] l_whole;
  logic y_start;

  assign square_whole = SquareW'(y1_q) * SquareW'(y1_q) + SquareW'(y2_q) * SquareW'(y2_q);
  assign q_half_whole = WideW'((square_whole + (SquareW'(1) << (QHalfDrop - 1))) >> QHalfDrop);
  assign l_whole = WideW'(k5_q) - $signed(q_half_whole);
  assign y_start = y_copies_equal && !$isunknown({y1_q, y2_q, k5_q});

  always_comb begin
    square_sum = '0;
    for (int n = 0; n < SquareTerms; n++) begin
      square_sum += square_terms[n];
    end
  end

  assign q_half_columns = (WideW'(q_high_q) << WideCut) + WideW'(q_low_q) + WideW'(q_carry_q);

  a_square_parts :
  assert property (@(posedge clk_i) y_start |=> square_sum == $past(square_whole))
  else $error("zq_likelihood: square parts disagree with the whole squares");

  a_q_half_columns :
  assert property (@(posedge clk_i) y_start |-> ##2 q_half_columns == $past(q_half_whole, 2))
  else $error("zq_likelihood: q_half from its columns disagrees with the whole sum");

  a_l_columns :
  assert property (@(posedge clk_i) y_start |-> ##3 l_wide == $past(l_whole, 3))
  else $error("zq_likelihood: k - q_half from its columns disagrees with the whole difference");

  // l saturates only below -2^31.
  logic l_below;

  assign l_below = l_whole < LlMin;

  a_l_saturated :
  assert property (@(posedge clk_i) y_start && l_below |-> ##4 WideW'(l_q) == LlMin)
  else $error("zq_likelihood: l below -2^31 not saturated to it");

  a_l_unsaturated :
  assert property (@(posedge clk_i) y_start && !l_below |-> ##4 WideW'(l_q) == $past(l_whole, 4))
  else $error("zq_likelihood: l saturated inside its range");

  // The output is known when the operands were known.
  logic distance_known;
  logic factor_known;
  logic operands_known;

  assign distance_known = !$isunknown({i_i, q_i, param_i.mu_i, param_i.mu_q});
  assign factor_known = !$isunknown({param_i.m11, param_i.m21, param_i.m22});
  assign operands_known = distance_known && factor_known && !$isunknown({param_i.shift, param_i.k});

  a_l_known :
  assert property (@(posedge clk_i) operands_known |-> ##Stages !$isunknown(l_o))
  else $error("zq_likelihood: l unknown from known operands");
`endif

endmodule
