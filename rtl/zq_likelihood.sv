// Log-likelihood of one state for an IQ point, eight register stages.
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
  localparam int unsigned LowW = 8;  // low, unsigned part of d
  localparam int unsigned HighW = DiffW - LowW;  // high, signed part of d
  localparam int unsigned PartW = MantW + HighW;  // m * d part, either half
  localparam int unsigned RawW = 35;  // y_raw plus rounding, one guard bit
  localparam int unsigned YW = 28;
  localparam int unsigned SqLowW = 14;  // low, unsigned part of y
  localparam int unsigned SqHighW = YW - SqLowW;  // high, signed part of y
  localparam int unsigned SquareW = 57;  // y^2, one guard bit
  localparam int unsigned QHalfW = 34;
  localparam int unsigned KW = 20;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned QHalfDrop = 23;

  localparam logic signed [RawW-1:0] YMax = RawW'((64'sd1 <<< (YW - 1)) - 1);
  localparam logic signed [RawW-1:0] YMin = -RawW'(64'sd1 <<< (YW - 1));
  localparam logic signed [LlW+2:0] LlMin = -(35'sd1 <<< (LlW - 1));

  // Channel fields share the entry and are decoded elsewhere.
  logic unused_fields;
  assign unused_fields = ^{param_i.field_a, param_i.field_b};

  // STAGE 1: DISTANCE FROM THE MEAN
  logic signed [DiffW-1:0] d1_q, d2_q;
  logic signed [MantW-1:0] m11_q, m21_q, m22_q;
  logic [ShiftW-1:0] shift1_q;
  logic signed [KW-1:0] k1_q;
  logic signed [RawW-1:0] rnd1_q;

  always_ff @(posedge clk_i) begin
    d1_q <= DiffW'(i_i) - DiffW'(param_i.mu_i);
    d2_q <= DiffW'(q_i) - DiffW'(param_i.mu_q);
    m11_q <= param_i.m11;
    m21_q <= param_i.m21;
    m22_q <= param_i.m22;
    shift1_q <= param_i.shift;
    k1_q <= param_i.k;
    rnd1_q <= (param_i.shift == '0) ? '0 : RawW'(1) << (param_i.shift - 1'b1);
  end

  // STAGE 2: PARTIAL PRODUCTS
  // Every m * d product is split on d into a signed high and an unsigned low part, so that no
  // multiplier is wider than 16 x 9 and the sum of the parts gets a stage of its own.
  logic signed [PartW-1:0] p11_high_q, p11_low_q, p21_high_q, p21_low_q, p22_high_q, p22_low_q;
  logic [ShiftW-1:0] shift2_q;
  logic signed [KW-1:0] k2_q;
  logic signed [RawW-1:0] rnd2_q;

  logic signed [HighW-1:0] d1_high, d2_high;
  logic [LowW-1:0] d1_low, d2_low;

  assign {d1_high, d1_low} = d1_q;
  assign {d2_high, d2_low} = d2_q;

  function automatic logic signed [PartW-1:0] mul_high(logic signed [MantW-1:0] m,
                                                       logic signed [HighW-1:0] high);
    return PartW'(m * high);
  endfunction

  function automatic logic signed [PartW-1:0] mul_low(logic signed [MantW-1:0] m,
                                                      logic [LowW-1:0] low);
    return PartW'(m * $signed({1'b0, low}));
  endfunction

  always_ff @(posedge clk_i) begin
    p11_high_q <= mul_high(m11_q, d1_high);
    p11_low_q <= mul_low(m11_q, d1_low);
    p21_high_q <= mul_high(m21_q, d2_high);
    p21_low_q <= mul_low(m21_q, d2_low);
    p22_high_q <= mul_high(m22_q, d2_high);
    p22_low_q <= mul_low(m22_q, d2_low);
    shift2_q <= shift1_q;
    k2_q <= k1_q;
    rnd2_q <= rnd1_q;
  end

  // STAGE 3: Y_RAW PLUS ROUNDING
  logic signed [RawW-1:0] y1_raw_q, y2_raw_q;
  logic [ShiftW-1:0] shift3_q;
  logic signed [KW-1:0] k3_q;

  function automatic logic signed [RawW-1:0] join_parts(logic signed [PartW-1:0] high,
                                                        logic signed [PartW-1:0] low);
    return (RawW'(high) <<< LowW) + RawW'(low);
  endfunction

  always_ff @(posedge clk_i) begin
    y1_raw_q <= join_parts(p11_high_q, p11_low_q) + join_parts(p21_high_q, p21_low_q) + rnd2_q;
    y2_raw_q <= join_parts(p22_high_q, p22_low_q) + rnd2_q;
    shift3_q <= shift2_q;
    k3_q <= k2_q;
  end

  // STAGE 4: SHIFT AND SATURATE
  logic signed [YW-1:0] y1_q, y2_q;
  logic signed [KW-1:0] k4_q;

  function automatic logic signed [YW-1:0] scale_y(logic signed [RawW-1:0] raw,
                                                   logic [ShiftW-1:0] shift);
    logic signed [RawW-1:0] shifted;
    shifted = raw >>> shift;
    if (shifted > YMax) return YW'(YMax);
    if (shifted < YMin) return YW'(YMin);
    return YW'(shifted);
  endfunction

  always_ff @(posedge clk_i) begin
    y1_q <= scale_y(y1_raw_q, shift3_q);
    y2_q <= scale_y(y2_raw_q, shift3_q);
    k4_q <= k3_q;
  end

  // STAGE 5: SQUARE PARTIAL PRODUCTS
  // y = high * 2^14 + low, so y^2 = high^2 * 2^28 + low^2 + 2 * high * low * 2^14.
  logic [2*SqHighW-1:0] sq1_high_q, sq2_high_q;
  logic [2*SqLowW-1:0] sq1_low_q, sq2_low_q;
  logic signed [2*SqLowW:0] sq1_cross_q, sq2_cross_q;
  logic signed [KW-1:0] k5_q;

  logic signed [SqHighW-1:0] y1_high, y2_high;
  logic [SqLowW-1:0] y1_low, y2_low;

  assign {y1_high, y1_low} = y1_q;
  assign {y2_high, y2_low} = y2_q;

  function automatic logic [2*SqHighW-1:0] square_high(logic signed [SqHighW-1:0] high);
    return (2 * SqHighW)'(high * high);
  endfunction

  function automatic logic signed [2*SqLowW:0] square_cross(logic signed [SqHighW-1:0] high,
                                                            logic [SqLowW-1:0] low);
    return (2 * SqLowW + 1)'(high * $signed({1'b0, low}));
  endfunction

  always_ff @(posedge clk_i) begin
    sq1_high_q <= square_high(y1_high);
    sq1_low_q <= y1_low * y1_low;
    sq1_cross_q <= square_cross(y1_high, y1_low);
    sq2_high_q <= square_high(y2_high);
    sq2_low_q <= y2_low * y2_low;
    sq2_cross_q <= square_cross(y2_high, y2_low);
    k5_q <= k4_q;
  end

  // STAGE 6: SQUARES
  logic [SquareW-1:0] square1_q, square2_q;
  logic signed [KW-1:0] k6_q;

  function automatic logic [SquareW-1:0] join_square(
      logic [2*SqHighW-1:0] high, logic [2*SqLowW-1:0] low, logic signed [2*SqLowW:0] mixed);
    logic signed [SquareW-1:0] cross_wide;
    cross_wide = SquareW'(mixed);
    return SquareW'({high, low}) + SquareW'(cross_wide <<< (SqLowW + 1));
  endfunction

  always_ff @(posedge clk_i) begin
    square1_q <= join_square(sq1_high_q, sq1_low_q, sq1_cross_q);
    square2_q <= join_square(sq2_high_q, sq2_low_q, sq2_cross_q);
    k6_q <= k5_q;
  end

  // STAGE 7: HALF THE QUADRATIC FORM
  logic [QHalfW-1:0] q_half_q;
  logic signed [KW-1:0] k7_q;

  logic [SquareW-1:0] square_sum;
  assign square_sum = square1_q + square2_q + (SquareW'(1) << (QHalfDrop - 1));

  always_ff @(posedge clk_i) begin
    q_half_q <= QHalfW'(square_sum >> QHalfDrop);
    k7_q <= k6_q;
  end

  // STAGE 8: LIKELIHOOD
  logic signed [LlW+2:0] l_wide;
  logic signed [LlW-1:0] l_q;

  assign l_wide = (LlW + 3)'(k7_q) - $signed({1'b0, q_half_q});

  always_ff @(posedge clk_i) begin
    l_q <= (l_wide < LlMin) ? LlW'(LlMin) : LlW'(l_wide);
  end

  assign l_o = l_q;

endmodule
