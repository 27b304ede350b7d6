// Complex multiply-accumulate of one tone's boxcar sums and taps, then the output shift.
module zq_kernel_tone
  import zq_pkg::*;
(
    input  logic                      clk_i,
    input  zq_box_t                   box_i,         // cycle 0
    input  zq_tap_t                   tap_i,         // cycle 0
    input  logic                      first_i,       // cycle 1
    input  logic    [ZqOutShiftW-1:0] shift_i,
    input  logic                      low_valid_i,   // cycle 2
    input  logic                      mid_valid_i,   // cycle 3
    input  logic                      high_valid_i,  // cycle 4
    input  logic                      out_valid_i,   // cycle 5
    output zq_iq_t                    iq_o           // cycle 6
);

  // Pieces: a boxcar sum in three parts and a tap in two, each part 8 bits and signed only at the
  // top.
  localparam int unsigned PartW = 8;
  localparam int unsigned BoxParts = 3;
  localparam int unsigned TapParts = 2;
  localparam int unsigned PieceW = 2 * PartW + 3;  // the sum or difference of two part products
  localparam int unsigned Pieces = BoxParts * TapParts;

  // Columns of the accumulator, each with the carries it hands to the next.
  localparam int unsigned ProductW = ZqBoxW + ZqTapW + 1;  // Re or Im of b * w
  localparam int unsigned AccW = ZqKernelAccW;
  localparam int unsigned LowW = 14;
  localparam int unsigned MidW = 14;
  localparam int unsigned HighW = AccW - LowW - MidW;
  localparam int unsigned TermHighW = ProductW - LowW - MidW;
  localparam int unsigned LowSumW = LowW + 3;  // up to 7 terms
  localparam int unsigned MidSumW = MidW + 3;  // up to 6 terms
  localparam int unsigned MidAccW = MidW + 5;  // mid sum, running mid column, low carries
  localparam int unsigned HighSumW = TermHighW + 2;  // signed, lower columns' carries not yet in

  localparam logic signed [AccW-1:0] OutMax = AccW'((1 << (ZqSampleW - 1)) - 1);
  localparam logic signed [AccW-1:0] OutMin = AccW'(-(1 << (ZqSampleW - 1)));

  // OUTPUT SHIFT
  // The rounding constant 2^(s-1) of the output shift starts the accumulator, so that the window
  // end needs only the shift and the saturation. Each column takes its part of the constant from
  // a register, decoded a cycle ahead.
  function automatic logic [AccW-1:0] round_bit(logic [ZqOutShiftW-1:0] shift);
    return (shift == '0) ? '0 : AccW'(1) << (shift - 1'b1);
  endfunction

  logic [ZqOutShiftW-1:0] shift_q[2:4];
  logic [LowW-1:0] low_round_q;
  logic [MidW-1:0] mid_round_q;
  logic [HighW-1:0] high_round_q;
  // The final shift selects every shifter stage of Re and Im, and each quarter of each shifter
  // reads a copy of its own, which synthesis must not join.
  localparam int unsigned ShiftCopies = 4;
  localparam int unsigned ShiftCopyW = AccW / ShiftCopies;

  (* keep *) logic [ShiftCopies-1:0][ZqOutShiftW-1:0] re_shift_q, im_shift_q;

  always_ff @(posedge clk_i) begin
    shift_q[2] <= shift_i;
    for (int n = 3; n <= 4; n++) shift_q[n] <= shift_q[n-1];
    re_shift_q   <= {ShiftCopies{shift_q[4]}};
    im_shift_q   <= {ShiftCopies{shift_q[4]}};
    low_round_q  <= LowW'(round_bit(shift_i));
    mid_round_q  <= MidW'(round_bit(shift_q[2]) >> LowW);
    high_round_q <= HighW'(round_bit(shift_q[3]) >> (LowW + MidW));
  end

  // FIRST-BOXCAR FLAGS
  // A flag selects the start value in place of the running sum for a whole column, so each half
  // of each column reads a copy of its own, which synthesis must not join.
  localparam int unsigned FirstCopies = 4;  // low and high half of Re, then of Im

  (* keep *) logic [FirstCopies-1:0] low_first_q, mid_first_q, high_first_q;

  always_ff @(posedge clk_i) begin
    low_first_q  <= {FirstCopies{first_i}};
    mid_first_q  <= {FirstCopies{low_first_q[0]}};
    high_first_q <= {FirstCopies{mid_first_q[0]}};
  end

  function automatic logic [AccW-1:0] start_or_sum(logic [1:0] first, int width,
                                                   logic [AccW-1:0] start, logic [AccW-1:0] sum);
    logic [AccW-1:0] picked;
    for (int n = 0; n < AccW; n++) begin
      picked[n] = first[n>=width/2] ? start[n] : sum[n];
    end
    return picked;
  endfunction

  // STAGE 1: COPIES
  // Each product reads copies of its boxcar sum and tap of its own, and each box part of a product
  // a tap copy of its own, which synthesis must not join, to keep the load on each register low.
  (* keep *) logic signed [ZqBoxW-1:0] bi_ii_q, bi_iq_q, bq_qq_q, bq_qi_q;
  (* keep *) logic signed [ZqTapW-1:0] wi_ii_q[BoxParts], wi_qi_q[BoxParts];
  (* keep *) logic signed [ZqTapW-1:0] wq_qq_q[BoxParts], wq_iq_q[BoxParts];

  always_ff @(posedge clk_i) begin
    bi_ii_q <= box_i.i;
    bi_iq_q <= box_i.i;
    bq_qq_q <= box_i.q;
    bq_qi_q <= box_i.q;
    for (int m = 0; m < BoxParts; m++) begin
      wi_ii_q[m] <= tap_i.i;
      wi_qi_q[m] <= tap_i.i;
      wq_qq_q[m] <= tap_i.q;
      wq_iq_q[m] <= tap_i.q;
    end
  end

  // STAGE 2: PIECES
  // A piece of Re is the difference of the part products of bi wi and bq wq at the same place, and
  // a piece of Im the sum of those of bi wq and bq wi, so that the column sums of stage 3 take half
  // as many terms.
  typedef logic signed [Pieces-1:0][PieceW-1:0] pieces_t;

  // Each part product is a row product with one row for each bit of the tap part. A signed tap
  // part has its top row of negative weight, and a signed box part is sign-extended.
  if (PartW > ZqRowsMaxW || PieceW > ZqRowProductW) begin : g_bad_part_width
    $error("zq_kernel_tone: a part product does not fit the row product");
  end

  function automatic logic signed [ZqRowProductW-1:0] part_product(
      logic [PartW-1:0] b, logic b_signed, logic [PartW-1:0] w, logic w_signed);
    logic signed [ZqRowProductW-1:0] b_ext;
    b_ext = b_signed ? ZqRowProductW'($signed(b)) : ZqRowProductW'(b);
    return row_product(ZqRowsMaxW'(w), PartW, w_signed, b_ext);
  endfunction

  function automatic logic [PartW-1:0] box_part(logic signed [ZqBoxW-1:0] b, int m);
    return (m == BoxParts - 1) ? PartW'($signed(b[ZqBoxW-1:2*PartW])) : b[m*PartW+:PartW];
  endfunction

  function automatic pieces_t pieces(
      logic signed [ZqBoxW-1:0] b1, logic signed [ZqTapW-1:0] w1[BoxParts],
      logic signed [ZqBoxW-1:0] b2, logic signed [ZqTapW-1:0] w2[BoxParts], logic subtract);
    pieces_t p;
    logic signed [ZqRowProductW-1:0] first, second;
    for (int m = 0; m < BoxParts; m++) begin
      for (int n = 0; n < TapParts; n++) begin
        first = part_product(box_part(b1, m), m == BoxParts - 1, w1[m][n*PartW+:PartW],
                             n == TapParts - 1);
        second = part_product(box_part(b2, m), m == BoxParts - 1, w2[m][n*PartW+:PartW],
                              n == TapParts - 1);
        p[m*TapParts+n] = PieceW'(subtract ? first - second : first + second);
      end
    end
    return p;
  endfunction

  pieces_t re_q, im_q;

  always_ff @(posedge clk_i) begin
    re_q <= pieces(bi_ii_q, wi_ii_q, bq_qq_q, wq_qq_q, 1'b1);
    im_q <= pieces(bi_iq_q, wq_iq_q, bq_qi_q, wi_qi_q, 1'b0);
  end

  // STAGE 3: COLUMN SUMS AND LOW COLUMN
  typedef struct packed {
    logic [LowSumW-1:0]         low;
    logic [MidSumW-1:0]         mid;
    logic signed [HighSumW-1:0] high;
  } columns_t;

  function automatic columns_t columns(pieces_t piece, logic [LowW-1:0] low_acc);
    logic [ProductW-1:0] term;
    columns_t sum;
    sum.low  = LowSumW'(low_acc);
    sum.mid  = '0;
    sum.high = '0;
    for (int n = 0; n < Pieces; n++) begin
      term = ProductW'($signed(piece[n])) << (PartW * (n / TapParts + n % TapParts));
      sum.low += LowSumW'(term[LowW-1:0]);
      sum.mid += MidSumW'(term[LowW+MidW-1:LowW]);
      sum.high += HighSumW'($signed(term[ProductW-1:LowW+MidW]));
    end
    return sum;
  endfunction

  columns_t re_col, im_col;
  logic [LowW-1:0] re_low_acc, im_low_acc;
  columns_t re_col_q, im_col_q;

  assign re_low_acc = LowW'(start_or_sum(
      low_first_q[1:0], LowW, AccW'(low_round_q), AccW'(re_col_q.low[LowW-1:0])
  ));
  assign im_low_acc = LowW'(start_or_sum(
      low_first_q[3:2], LowW, AccW'(low_round_q), AccW'(im_col_q.low[LowW-1:0])
  ));
  assign re_col = columns(re_q, re_low_acc);
  assign im_col = columns(im_q, im_low_acc);

  always_ff @(posedge clk_i) begin
    if (low_valid_i) begin
      re_col_q <= re_col;
      im_col_q <= im_col;
    end
  end

  // STAGE 4: MID COLUMN
  typedef struct packed {
    logic signed [HighSumW-1:0] high_sum;
    logic [MidAccW-1:0]         mid;
    logic [LowW-1:0]            low;
  } mid_t;

  function automatic mid_t add_mid(columns_t col, logic [MidW-1:0] mid_acc);
    mid_t next;
    next.high_sum = col.high;
    next.mid = MidAccW'(mid_acc) + MidAccW'(col.mid) + MidAccW'(col.low[LowSumW-1:LowW]);
    next.low = col.low[LowW-1:0];
    return next;
  endfunction

  mid_t re_mid_q, im_mid_q;

  always_ff @(posedge clk_i) begin
    if (mid_valid_i) begin
      re_mid_q <= add_mid(
          re_col_q,
          MidW'(start_or_sum(
              mid_first_q[1:0], MidW, AccW'(mid_round_q), AccW'(re_mid_q.mid[MidW-1:0])))
      );
      im_mid_q <= add_mid(
          im_col_q,
          MidW'(start_or_sum(
              mid_first_q[3:2], MidW, AccW'(mid_round_q), AccW'(im_mid_q.mid[MidW-1:0])))
      );
    end
  end

  // STAGE 5: HIGH COLUMN
  function automatic logic [AccW-1:0] add_high(mid_t mid, logic [HighW-1:0] high_acc);
    logic [HighW-1:0] high;
    high = high_acc + HighW'(mid.high_sum) + HighW'(mid.mid[MidAccW-1:MidW]);
    return {high, mid.mid[MidW-1:0], mid.low};
  endfunction

  logic signed [AccW-1:0] re_acc_q, im_acc_q;

  always_ff @(posedge clk_i) begin
    if (high_valid_i) begin
      re_acc_q <= add_high(
          re_mid_q,
          HighW'(start_or_sum(
              high_first_q[1:0], HighW, AccW'(high_round_q), AccW'(re_acc_q[AccW-1:LowW+MidW])))
      );
      im_acc_q <= add_high(
          im_mid_q,
          HighW'(start_or_sum(
              high_first_q[3:2], HighW, AccW'(high_round_q), AccW'(im_acc_q[AccW-1:LowW+MidW])))
      );
    end
  end

  // STAGE 6: SHIFT AND SATURATE
  // The shifter is written out stage by stage, so that bit b takes its selects from copy
  // b / ShiftCopyW.
  function automatic zq_sample_t shift_sat(logic signed [AccW-1:0] acc,
                                           logic [ShiftCopies-1:0][ZqOutShiftW-1:0] shift);
    logic signed [AccW-1:0] shifted, next;
    zq_sample_t saturated;
    shifted = acc;
    for (int stage = 0; stage < ZqOutShiftW; stage++) begin
      for (int b = 0; b < AccW; b++) begin
        if (!shift[b/ShiftCopyW][stage]) begin
          next[b] = shifted[b];
        end else if (b + (1 << stage) < AccW) begin
          next[b] = shifted[b+(1<<stage)];
        end else begin
          next[b] = shifted[AccW-1];
        end
      end
      shifted = next;
    end
    if (shifted > OutMax) begin
      saturated = zq_sample_t'(OutMax);
    end else if (shifted < OutMin) begin
      saturated = zq_sample_t'(OutMin);
    end else begin
      saturated = zq_sample_t'(shifted);
    end
    return saturated;
  endfunction

  always_ff @(posedge clk_i) begin
    if (out_valid_i) begin
      iq_o.i <= shift_sat(re_acc_q, re_shift_q);
      iq_o.q <= shift_sat(im_acc_q, im_shift_q);
    end
  end

endmodule
