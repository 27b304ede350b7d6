// Complex multiply-accumulate of one tone's boxcar sums and taps, then the output shift.
module zq_kernel_tone
  import zq_pkg::*;
(
    input  logic                      clk_i,
    input  zq_tap_t                   tap_i,          // cycle -1
    input  zq_box_t                   box_i,          // cycle 0
    input  logic                      low_valid_i,    // cycle 1
    input  logic                      low_first_i,    // cycle 1
    input  logic                      mid_valid_i,    // cycle 2
    input  logic                      mid_first_i,    // cycle 2
    input  logic                      high_valid_i,   // cycle 3
    input  logic                      high_first_i,   // cycle 3
    input  logic                      shift_valid_i,  // cycle 4
    input  logic    [ZqOutShiftW-1:0] shift_i,        // cycle 4
    input  logic                      round_valid_i,  // cycle 5
    output zq_iq_t                    iq_o            // cycle 6
);

  // Pieces: a boxcar sum in three parts and a tap in two, each part at most 9 bits signed.
  localparam int unsigned PartW = 9;
  localparam int unsigned PartStep = 8;
  localparam int unsigned BoxParts = 3;
  localparam int unsigned TapParts = 2;
  localparam int unsigned PieceW = 2 * PartW;
  localparam int unsigned Pieces = BoxParts * TapParts;
  localparam int unsigned Terms = 2 * Pieces;  // two products in each of Re and Im

  // Columns of the accumulator, each with the carries it hands to the next.
  localparam int unsigned ProductW = ZqBoxW + ZqTapW + 1;  // Re or Im of b * w
  localparam int unsigned AccW = ZqKernelAccW;
  localparam int unsigned ColW = 13;
  localparam int unsigned HighW = AccW - 2 * ColW;
  localparam int unsigned TermHighW = ProductW - 2 * ColW;
  localparam int unsigned LowSumW = ColW + 4;  // up to 13 columns of 13 bits
  localparam int unsigned MidSumW = ColW + 4;  // up to 12 columns of 13 bits
  localparam int unsigned MidAccW = ColW + 5;  // mid sum, its column and the low carries
  localparam int unsigned HighSumW = TermHighW + 2;  // signed, lower columns' carries not yet in

  // Output shift and rounding
  localparam int unsigned CutW = ZqSampleW + 2;  // (A + r) >>> s, before the final halving
  localparam int unsigned WideW = AccW + 1;

  localparam logic signed [CutW-1:0] CutMax = {1'b0, {(CutW - 1) {1'b1}}};
  localparam logic signed [CutW-1:0] CutMin = {1'b1, {(CutW - 1) {1'b0}}};
  localparam logic signed [CutW:0] OutMax = (CutW + 1)'((1 << (ZqSampleW - 1)) - 1);
  localparam logic signed [CutW:0] OutMin = (CutW + 1)'(-(1 << (ZqSampleW - 1)));

  // TAP COPIES
  // Each product reads a copy of its tap part of its own, which synthesis must not join with the
  // others, to keep the load on each register low.
  (* keep *) logic signed [ZqTapW-1:0] wi_ii_q, wi_qi_q, wq_qq_q, wq_iq_q;

  always_ff @(posedge clk_i) begin
    wi_ii_q <= tap_i.i;
    wi_qi_q <= tap_i.i;
    wq_qq_q <= tap_i.q;
    wq_iq_q <= tap_i.q;
  end

  // STAGE 1: PIECES
  typedef logic signed [Pieces-1:0][PieceW-1:0] pieces_t;

  function automatic logic signed [PartW-1:0] box_part(logic signed [ZqBoxW-1:0] b, int part);
    if (part == BoxParts - 1) return PartW'($signed(b[ZqBoxW-1:2*PartStep]));
    return $signed({1'b0, b[part*PartStep+:PartStep]});
  endfunction

  function automatic logic signed [PartW-1:0] tap_part(logic signed [ZqTapW-1:0] w, int part);
    if (part == TapParts - 1) return PartW'($signed(w[ZqTapW-1:PartStep]));
    return $signed({1'b0, w[PartStep-1:0]});
  endfunction

  function automatic pieces_t pieces(logic signed [ZqBoxW-1:0] b, logic signed [ZqTapW-1:0] w);
    pieces_t p;
    for (int m = 0; m < BoxParts; m++) begin
      for (int n = 0; n < TapParts; n++) begin
        p[m*TapParts+n] = box_part(b, m) * tap_part(w, n);
      end
    end
    return p;
  endfunction

  pieces_t ii_q, qq_q, iq_q, qi_q;

  always_ff @(posedge clk_i) begin
    ii_q <= pieces(box_i.i, wi_ii_q);
    qq_q <= pieces(box_i.q, wq_qq_q);
    iq_q <= pieces(box_i.i, wq_iq_q);
    qi_q <= pieces(box_i.q, wi_qi_q);
  end

  // STAGE 2: COLUMN SUMS AND LOW COLUMN ACCUMULATE
  // A subtracted piece enters as its complement, and the low column adds the missing ones.
  typedef struct packed {
    logic [LowSumW-1:0]         low;
    logic [MidSumW-1:0]         mid;
    logic signed [HighSumW-1:0] high;
  } columns_t;

  function automatic columns_t columns(pieces_t plus, pieces_t other, logic subtract,
                                       logic [ColW-1:0] low_acc);
    logic [ProductW-1:0] term;
    columns_t sum;
    sum.low  = LowSumW'(low_acc) + (subtract ? LowSumW'(Pieces) : '0);
    sum.mid  = '0;
    sum.high = '0;
    for (int n = 0; n < Terms; n++) begin
      int piece;
      piece = n % Pieces;
      term  = (n < Pieces) ? ProductW'($signed(plus[piece])) : ProductW'($signed(other[piece]));
      term  = term << (PartStep * (piece / TapParts + piece % TapParts));
      if (subtract && n >= Pieces) term = ~term;
      sum.low += LowSumW'(term[ColW-1:0]);
      sum.mid += MidSumW'(term[2*ColW-1:ColW]);
      sum.high += HighSumW'($signed(term[ProductW-1:2*ColW]));
    end
    return sum;
  endfunction

  columns_t re_col, im_col;
  logic [ColW-1:0] re_low_acc, im_low_acc;
  columns_t re_col_q, im_col_q;

  assign re_low_acc = low_first_i ? '0 : re_col_q.low[ColW-1:0];
  assign im_low_acc = low_first_i ? '0 : im_col_q.low[ColW-1:0];
  assign re_col = columns(ii_q, qq_q, 1'b1, re_low_acc);
  assign im_col = columns(iq_q, qi_q, 1'b0, im_low_acc);

  always_ff @(posedge clk_i) begin
    if (low_valid_i) begin
      re_col_q <= re_col;
      im_col_q <= im_col;
    end
  end

  // STAGE 3: MID COLUMN
  typedef struct packed {
    logic signed [HighSumW-1:0] high_sum;
    logic [MidAccW-1:0]         mid;
    logic [ColW-1:0]            low;
  } mid_t;

  function automatic mid_t add_mid(columns_t col, logic [ColW-1:0] mid_acc);
    mid_t next;
    next.high_sum = col.high;
    next.mid = MidAccW'(mid_acc) + MidAccW'(col.mid) + MidAccW'(col.low[LowSumW-1:ColW]);
    next.low = col.low[ColW-1:0];
    return next;
  endfunction

  mid_t re_mid_q, im_mid_q;

  always_ff @(posedge clk_i) begin
    if (mid_valid_i) begin
      re_mid_q <= add_mid(re_col_q, mid_first_i ? '0 : re_mid_q.mid[ColW-1:0]);
      im_mid_q <= add_mid(im_col_q, mid_first_i ? '0 : im_mid_q.mid[ColW-1:0]);
    end
  end

  // STAGE 4: HIGH COLUMN
  function automatic logic [AccW-1:0] add_high(mid_t mid, logic [HighW-1:0] high_acc);
    logic [HighW-1:0] high;
    high = high_acc + HighW'(mid.high_sum) + HighW'(mid.mid[MidAccW-1:ColW]);
    return {high, mid.mid[ColW-1:0], mid.low};
  endfunction

  logic signed [AccW-1:0] re_acc_q, im_acc_q;

  always_ff @(posedge clk_i) begin
    if (high_valid_i) begin
      re_acc_q <= add_high(re_mid_q, high_first_i ? '0 : re_acc_q[AccW-1:2*ColW]);
      im_acc_q <= add_high(im_mid_q, high_first_i ? '0 : im_acc_q[AccW-1:2*ColW]);
    end
  end

  // STAGE 5: SHIFT
  // (A + 2^(s-1)) >>> s is taken as ((2A >>> s) + 1) >>> 1, which also holds for s = 0. The
  // shifted value is clamped to s18 first, which changes no saturated result.
  function automatic logic signed [CutW-1:0] shift_cut(logic signed [AccW-1:0] acc,
                                                       logic [ZqOutShiftW-1:0] shift);
    logic signed [WideW-1:0] wide;
    wide = $signed({acc, 1'b0}) >>> shift;
    if (wide > WideW'(CutMax)) return CutMax;
    if (wide < WideW'(CutMin)) return CutMin;
    return CutW'(wide);
  endfunction

  logic signed [CutW-1:0] re_cut_q, im_cut_q;

  always_ff @(posedge clk_i) begin
    if (shift_valid_i) begin
      re_cut_q <= shift_cut(re_acc_q, shift_i);
      im_cut_q <= shift_cut(im_acc_q, shift_i);
    end
  end

  // STAGE 6: ROUND AND SATURATE
  function automatic zq_sample_t round_sat(logic signed [CutW-1:0] cut);
    logic signed [CutW:0] rounded;
    rounded = ((CutW + 1)'(cut) + (CutW + 1)'(1)) >>> 1;
    if (rounded > OutMax) return zq_sample_t'(OutMax);
    if (rounded < OutMin) return zq_sample_t'(OutMin);
    return zq_sample_t'(rounded);
  endfunction

  always_ff @(posedge clk_i) begin
    if (round_valid_i) begin
      iq_o.i <= round_sat(re_cut_q);
      iq_o.q <= round_sat(im_cut_q);
    end
  end

endmodule
