// Oscillator of one tone: cosine and negated sine of four phases per clock, three register stages.
module zq_nco
  import zq_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic        [ZqPhaseW-1:0] freq_i,
    input  logic        [ZqPhaseW-1:0] phase_i,
    input  logic                       start_i,
    input  logic        [         1:0] start_lane_i,
    output logic signed [   ZqLoW-1:0] cos_o       [ZqWordLanes],
    output logic signed [   ZqLoW-1:0] neg_sin_o   [ZqWordLanes]   // -sin
);

  localparam int unsigned Lanes = ZqWordLanes;
  localparam int unsigned Restarts = 2 * Lanes;  // PHASE + j FREQ for j = 0 .. 2 Lanes - 1
  localparam int unsigned QuadrantLsb = 30;
  localparam int unsigned IndexLsb = 22;
  localparam int unsigned IndexW = 8;
  localparam int unsigned FracLsb = 10;
  localparam int unsigned FracW = 12;
  localparam int unsigned ValueW = 15;  // table entries, u15
  localparam int unsigned RadW = 16;
  localparam int unsigned OffsetProductW = FracW + RadW;
  localparam int unsigned OffsetShift = 14;
  localparam int unsigned OffsetW = 13;  // d, 2^-20 rad
  localparam int unsigned OffsetLowW = 6;  // offset bits below the split
  localparam int unsigned ValueLowW = 8;  // table value bits below the split
  localparam int unsigned HighHighW = OffsetW - OffsetLowW + ValueW - ValueLowW;
  localparam int unsigned HighLowW = OffsetW - OffsetLowW + ValueLowW;
  localparam int unsigned LowHighW = OffsetLowW + ValueW - ValueLowW + 1;
  localparam int unsigned LowLowW = OffsetLowW + ValueLowW + 2;
  localparam int unsigned LowKeptW = LowLowW - OffsetLowW;
  localparam int unsigned ProductShift = 20;
  localparam int unsigned FixShift = ProductShift - OffsetLowW;
  localparam int unsigned BaseW = ValueW + 1;
  localparam int unsigned QuadW = BaseW + FixShift;
  localparam int unsigned BlockW = QuadW / 3;
  localparam int unsigned Candidates = 4;
  localparam int unsigned Fixes = 2;  // 0 from the cosine value for sq, 1 from the sine for cq
  localparam int unsigned NegateCopies = 3;

  localparam int SignFold = (1 << (FixShift - 1)) -
      (1 << (HighHighW - 1 + ValueW - ValueLowW + 1)) - (1 << (HighLowW - 1)) -
      (1 << (LowHighW - 1 + ValueLowW - OffsetLowW)) - (1 << (LowKeptW - 1));
  localparam int BaseFold = SignFold >>> FixShift;  // added to the base in stage 2
  localparam int LowFold = SignFold - (BaseFold << FixShift);  // placed below the base
  localparam int DifferenceAdd = 261;  // for base - fix

  localparam logic signed [RadW-1:0] RadPerStep = 16'sd25736;  // pi 2^13
  localparam logic signed [OffsetProductW-1:0] OffsetRound = 1 <<< (OffsetShift - 1);

  if (ZqPhaseW != QuadrantLsb + 2 || IndexLsb + IndexW != QuadrantLsb || FracLsb + FracW != IndexLsb)
  begin : g_bad_phase
    $error("zq_nco: phase fields do not tile the phase word");
  end

  if (LowFold + DifferenceAdd >= (1 << FixShift)) begin : g_bad_fold
    $error("zq_nco: the constants do not fit below the base");
  end

  // Phase offset d from the table point, in 2^-20 rad.
  function automatic logic signed [OffsetW-1:0] phase_offset(logic [ZqPhaseW-1:0] phase);
    logic signed [FracW-1:0] frac;  // u
    logic signed [OffsetProductW-1:0] product;
    frac = {!phase[IndexLsb-1], phase[FracLsb+:FracW-1]};
    product = frac * RadPerStep;
    return OffsetW'((product + OffsetRound) >>> OffsetShift);
  endfunction

  // DERIVED MULTIPLES
  // FREQ and PHASE change only while the feedline is idle. They are registered as they arrive, and
  // their multiples follow a change three cycles later. The restart phases of the start word come
  // first, and those of the word after it take one more add. The phase offsets and table values of
  // the start word are held too, which keeps the window start out of the lookup and the offset
  // products.
  logic [ZqPhaseW-1:0] freq_in_q, phase_in_q, freq4_q;
  logic [ZqPhaseW-1:0] restart_q[Restarts];
  logic signed [OffsetW-1:0] restart_offset_q[Lanes];
  logic [ValueW-1:0] restart_sin_q[Lanes], restart_cos_q[Lanes];
  logic [ZqPhaseW-1:0] restart_next[Restarts];

  // PHASE + j FREQ of the start word, 3 FREQ as a carry-save row
  logic [ZqPhaseW-1:0] triple_sum, triple_carry;

  assign restart_next[0] = phase_in_q;
  assign triple_sum = phase_in_q ^ freq_in_q ^ (freq_in_q << 1);
  assign triple_carry = ((phase_in_q & freq_in_q) | (phase_in_q & (freq_in_q << 1)) |
      (freq_in_q & (freq_in_q << 1))) << 1;

  zq_split_add #(
      .Width(ZqPhaseW)
  ) u_restart_1 (
      .a_i    (phase_in_q),
      .b_i    (freq_in_q),
      .carry_i(1'b0),
      .sum_o  (restart_next[1])
  );

  zq_split_add #(
      .Width(ZqPhaseW)
  ) u_restart_2 (
      .a_i    (phase_in_q),
      .b_i    (freq_in_q << 1),
      .carry_i(1'b0),
      .sum_o  (restart_next[2])
  );

  zq_split_add #(
      .Width(ZqPhaseW)
  ) u_restart_3 (
      .a_i    (triple_sum),
      .b_i    (triple_carry),
      .carry_i(1'b0),
      .sum_o  (restart_next[3])
  );

  // the word after, four steps on
  for (genvar j = Lanes; j < Restarts; j++) begin : g_restart_far
    zq_split_add #(
        .Width(ZqPhaseW)
    ) u_restart (
        .a_i    (restart_q[j-Lanes]),
        .b_i    (freq4_q),
        .carry_i(1'b0),
        .sum_o  (restart_next[j])
    );
  end

  // table values of the start word
  logic [ValueW-1:0] restart_sin[Lanes], restart_cos[Lanes];

  for (genvar j = 0; j < Lanes; j++) begin : g_restart_lookup
    zq_nco_table u_table (
        .index_i(restart_q[j][IndexLsb+:IndexW]),
        .sin_o  (restart_sin[j]),
        .cos_o  (restart_cos[j])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_in_q <= '0;
      phase_in_q <= '0;
      freq4_q <= '0;
      restart_q <= '{default: '0};
      restart_offset_q <= '{default: '0};
      restart_sin_q <= '{default: '0};
      restart_cos_q <= '{default: '0};
    end else begin
      freq_in_q <= freq_i;
      phase_in_q <= phase_i;
      freq4_q <= freq_in_q << 2;
      restart_q <= restart_next;
      for (int j = 0; j < Lanes; j++) begin
        restart_offset_q[j] <= phase_offset(restart_q[j]);
        restart_sin_q[j] <= restart_sin[j];
        restart_cos_q[j] <= restart_cos[j];
      end
    end
  end

  // PHASE ACCUMULATOR
  // Each lane runs its own accumulator, which holds the lane's phase for the word at the input. From
  // the start lane on, a window's first word takes its phases from PHASE, and the lanes before it
  // keep running. Every lane of the next word lies in the window, so all four accumulators restart.
  logic [ZqPhaseW-1:0] running_q[Lanes];
  logic [Lanes-1:0] restart;  // lanes from the start lane on

  assign restart = start_i ? {Lanes{1'b1}} << start_lane_i : '0;

  for (genvar l = 0; l < Lanes; l++) begin : g_phase
    logic [ZqPhaseW-1:0] running_next;

    zq_split_add #(
        .Width(ZqPhaseW)
    ) u_step (
        .a_i    (running_q[l]),
        .b_i    (freq4_q),
        .carry_i(1'b0),
        .sum_o  (running_next)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        running_q[l] <= '0;
      end else if (start_i) begin
        running_q[l] <= restart_q[3'(l)+3'(Lanes)-3'(start_lane_i)];
      end else begin
        running_q[l] <= running_next;
      end
    end
  end

  // STAGE 1: TABLE LOOKUP
  // The table is read at the running phase, and a restarting lane takes the values held for its
  // restart phase after the lookup. Each part of each offset product reads a copy of its offset
  // part of its own, which synthesis must not join.
  localparam int unsigned OffsetHighW = OffsetW - OffsetLowW;

  (* keep *)logic [OffsetHighW-1:0] offset_high1_q[Lanes][Fixes][2];
  (* keep *)logic [ OffsetLowW-1:0] offset_low1_q [Lanes][Fixes][2];
  logic [ValueW-1:0] sin1_q[Lanes], cos1_q[Lanes];
  logic [1:0] quadrant1_q[Lanes];
  // The signs of the sums of sq and cq in stage 3, a copy each for the high parts, the low parts
  // and the bases, which keeps the load on every register low.
  (* keep *) logic [Fixes-1:0] negate1_q[Lanes][NegateCopies];

  for (genvar l = 0; l < Lanes; l++) begin : g_lookup
    logic [1:0] step;  // from the start lane
    logic [ValueW-1:0] table_sin, table_cos;
    logic signed [OffsetW-1:0] offset_next;
    logic [1:0] quadrant;
    logic [Fixes-1:0] negate;

    assign step = 2'(l) - start_lane_i;
    assign offset_next = restart[l] ? restart_offset_q[step] : phase_offset(running_q[l]);
    assign quadrant = restart[l] ? restart_q[3'(step)][QuadrantLsb+:2] :
        running_q[l][QuadrantLsb+:2];
    assign negate = {quadrant[1] ~^ quadrant[0], !quadrant[1]};

    zq_nco_table u_table (
        .index_i(running_q[l][IndexLsb+:IndexW]),
        .sin_o  (table_sin),
        .cos_o  (table_cos)
    );

    always_ff @(posedge clk_i) begin
      for (int f = 0; f < Fixes; f++) begin
        for (int k = 0; k < 2; k++) begin
          offset_high1_q[l][f][k] <= offset_next[OffsetW-1:OffsetLowW];
          offset_low1_q[l][f][k]  <= offset_next[OffsetLowW-1:0];
        end
      end
      sin1_q[l] <= restart[l] ? restart_sin_q[step] : table_sin;
      cos1_q[l] <= restart[l] ? restart_cos_q[step] : table_cos;
      quadrant1_q[l] <= quadrant;
      negate1_q[l] <= '{default: negate};
    end
  end

  // STAGE 2: INTERPOLATION PRODUCTS
  // Each product d v is taken in four parts, at bit 6 of d and bit 8 of v, so that each part has
  // a short carry chain. The low 6 bits of the low-by-low part cannot carry into the kept bits and
  // are dropped. The base of each sum, +-s or +-c, is formed here from the signs set in stage 1.
  typedef logic [HighHighW-1:0] high_high_t;
  typedef logic [HighLowW-1:0] high_low_t;
  typedef logic [LowHighW-1:0] low_high_t;
  typedef logic [LowKeptW-1:0] low_kept_t;
  typedef logic signed [BaseW-1:0] base_t;

  // Each part is a row product with one row for each bit of the offset part. Unsigned parts enter
  // with a zero sign bit, so their top row is empty.
  localparam int unsigned RowW = OffsetHighW + 1;  // an offset part with its sign
  localparam int unsigned MultiplicandW = ValueLowW + 1;  // a value part with a zero sign

  if (RowW > ZqRowsMaxW || RowW + MultiplicandW > ZqRowProductW) begin : g_bad_part_width
    $error("zq_nco: an interpolation part does not fit the row product");
  end

  high_high_t high_high2_q[Lanes][Fixes];
  high_low_t high_low2_q[Lanes][Fixes];
  low_high_t low_high2_q[Lanes][Fixes];
  low_kept_t low_low2_q[Lanes][Fixes];
  base_t base2_q[Lanes][Fixes];
  logic [Fixes-1:0] negate2_q[Lanes];
  logic swap2_q[Lanes];  // the cosine takes the sum of sq

  for (genvar l = 0; l < Lanes; l++) begin : g_product
    logic negate_sin, negate_cos;

    assign negate_sin = negate1_q[l][2][0];
    assign negate_cos = negate1_q[l][2][1];

    for (genvar f = 0; f < Fixes; f++) begin : g_fix
      logic [ValueW-1:0] value;
      logic signed [RowW-1:0] offset_high[2];
      logic signed [RowW-1:0] offset_low[2];  // unsigned, with a zero sign bit
      logic signed [MultiplicandW-1:0] value_high;  // unsigned, with a zero sign bit
      logic signed [MultiplicandW-1:0] value_low;  // unsigned, with a zero sign bit
      logic signed [LowLowW-1:0] low_low;

      logic negate_high, negate_low;
      logic signed [HighHighW-1:0] high_high;
      logic signed [ HighLowW-1:0] high_low;
      logic signed [ LowHighW-1:0] low_high;

      for (genvar k = 0; k < 2; k++) begin : g_copy
        assign offset_high[k] = RowW'($signed(offset_high1_q[l][f][k]));
        assign offset_low[k]  = $signed(RowW'(offset_low1_q[l][f][k]));
      end

      assign negate_high = negate1_q[l][0][f];
      assign negate_low = negate1_q[l][1][f];
      assign value = (f == 0) ? cos1_q[l] : sin1_q[l];
      assign value_high = MultiplicandW'({1'b0, value[ValueW-1:ValueLowW]});
      assign value_low = $signed({1'b0, value[ValueLowW-1:0]});
      assign high_high = HighHighW'(row_product(offset_high[0], RowW, 1'b1, value_high));
      assign high_low = HighLowW'(row_product(offset_high[1], RowW, 1'b1, value_low));
      assign low_high = LowHighW'(row_product(offset_low[0], RowW, 1'b1, value_high));
      assign low_low = LowLowW'(row_product(offset_low[1], RowW, 1'b1, value_low));

      // Parts of a difference are held inverted, and every part with its sign bit flipped, so that
      // stage 3 extends them with zeros.
      always_ff @(posedge clk_i) begin
        high_high2_q[l][f] <= high_high ^ {!negate_high, {(HighHighW - 1) {negate_high}}};
        high_low2_q[l][f] <= high_low ^ {!negate_high, {(HighLowW - 1) {negate_high}}};
        low_high2_q[l][f] <= low_high ^ {!negate_low, {(LowHighW - 1) {negate_low}}};
        low_low2_q[l][f] <= LowKeptW'(low_low >> OffsetLowW) ^
            {!negate_low, {(LowKeptW - 1) {negate_low}}};
      end
    end

    always_ff @(posedge clk_i) begin
      base2_q[l][0] <= (negate_sin ? ~BaseW'(sin1_q[l]) : BaseW'(sin1_q[l])) +
          (negate_sin ? BaseW'(BaseFold + 1) : BaseW'(BaseFold));
      base2_q[l][1] <= (negate_cos ? BaseW'(cos1_q[l]) : ~BaseW'(cos1_q[l])) +
          (negate_cos ? BaseW'(BaseFold) : BaseW'(BaseFold + 1));
      negate2_q[l] <= {negate_cos, negate_sin};
      swap2_q[l] <= quadrant1_q[l][0];
    end
  end

  // STAGE 3: SUMS
  // The candidates sq, cq, -sq, -cq are the sine of quadrants 0 to 3 in turn, so the cosine of
  // quadrant q is candidate q + 1 and the negated sine candidate q + 2. The clamp to +-32767 is
  // left out because sq and cq lie in 0 to 32767 at every table point and offset, which the table
  // generator checks. With z the four parts plus 2^13, base + fix is ((base << 14) + z) >>> 14.
  // Since -x = ~x + 1, base - fix is the same sum with the inverted parts and 261 added: 3 from
  // the four inversions and the rounding, and 258 for the ones below the two shifted parts. A part
  // with its sign bit flipped is 2^p too large, p being the sign bit's place in the sum. These
  // constants and the rounding are added to the base in stage 2 and below it here. The five rows
  // are reduced to two and added in three blocks, each upper block formed for both carries.
  typedef logic [QuadW-1:0] quad_word_t;

  function automatic quad_word_t carry_row(quad_word_t a, quad_word_t b, quad_word_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  logic signed [ZqLoW-1:0] cos3_q[Lanes], neg_sin3_q[Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_quadrant
    logic signed [ZqLoW-1:0] fixed[Fixes];

    for (genvar f = 0; f < Fixes; f++) begin : g_sum
      quad_word_t base_term, high_high_term, high_low_term, low_high_term, low_low_term;
      quad_word_t sum1, carry1, sum2, carry2, sum3, carry3;
      logic [BlockW:0] low_block;
      (* keep *) logic [BlockW:0] mid_block[2];
      (* keep *) logic [QuadW-2*BlockW-1:0] high_block[2];
      logic [BlockW:0] mid;
      logic signed [QuadW-1:0] sum;

      assign base_term = (QuadW'(base2_q[l][f]) << FixShift) |
          QuadW'(negate2_q[l][f] ? LowFold + DifferenceAdd : LowFold);
      assign high_high_term = QuadW'(high_high2_q[l][f]) << (ValueW - ValueLowW + 1);
      assign high_low_term = QuadW'(high_low2_q[l][f]);
      assign low_high_term = QuadW'(low_high2_q[l][f]) << (ValueLowW - OffsetLowW);
      assign low_low_term = QuadW'(low_low2_q[l][f]);

      assign sum1 = high_high_term ^ high_low_term ^ low_high_term;
      assign carry1 = carry_row(high_high_term, high_low_term, low_high_term);
      assign sum2 = sum1 ^ carry1 ^ low_low_term;
      assign carry2 = carry_row(sum1, carry1, low_low_term);
      assign sum3 = sum2 ^ carry2 ^ base_term;
      assign carry3 = carry_row(sum2, carry2, base_term);

      assign low_block = (BlockW + 1)'(sum3[BlockW-1:0]) + (BlockW + 1)'(carry3[BlockW-1:0]);
      for (genvar k = 0; k < 2; k++) begin : g_carry
        assign mid_block[k] = (BlockW + 1)'(sum3[BlockW+:BlockW]) +
            (BlockW + 1)'(carry3[BlockW+:BlockW]) + (BlockW + 1)'(k);
        assign high_block[k] = sum3[QuadW-1:2*BlockW] + carry3[QuadW-1:2*BlockW] +
            (QuadW - 2 * BlockW)'(k);
      end
      assign mid = low_block[BlockW] ? mid_block[1] : mid_block[0];
      assign sum = {
        mid[BlockW] ? high_block[1] : high_block[0], mid[BlockW-1:0], low_block[BlockW-1:0]
      };

      assign fixed[f] = ZqLoW'(sum >>> FixShift);
    end

    always_ff @(posedge clk_i) begin
      cos3_q[l] <= swap2_q[l] ? fixed[0] : fixed[1];
      neg_sin3_q[l] <= swap2_q[l] ? fixed[1] : fixed[0];
    end
  end

  assign cos_o = cos3_q;
  assign neg_sin_o = neg_sin3_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The phase checks hold from a window start on, until FREQ or PHASE change, and the restart
  // check while both have stayed put long enough to reach the multiples. The reset only disables
  // the checks here.
  /* verilator lint_off SYNCASYNCNET */
  logic [ZqPhaseW-1:0] phase[Lanes];  // the phase that each lane's lookup stands for

  for (genvar l = 0; l < Lanes; l++) begin : g_check_phase
    assign phase[l] = restart[l] ? restart_q[3'(g_lookup[l].step)] : running_q[l];
  end

  logic [2:0] steady_q;
  logic steady, changed, tracking_q;
  logic [ZqPhaseW-1:0] last_phase_q;  // lane 3 of the word before

  assign changed = (freq_i != freq_in_q) || (phase_i != phase_in_q);
  assign steady  = &steady_q && !changed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steady_q <= '0;
      tracking_q <= 1'b0;
      last_phase_q <= '0;
    end else begin
      steady_q <= {steady_q[1:0], !changed};
      tracking_q <= !changed && (tracking_q || (start_i && steady));
      last_phase_q <= phase[Lanes-1];
    end
  end

  // Each word continues the phase of the one before, unless a window starts at its lane 0.
  logic following;
  logic [Lanes-1:0] start_at;

  assign following = tracking_q && !changed;
  assign start_at  = start_i ? Lanes'(1) << start_lane_i : '0;

  phase_continuous_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) following && !start_at[0] |-> phase[0] ==
      last_phase_q + freq_i)
  else $error("zq_nco: lane 0 does not continue the previous word's phase");

  for (genvar l = 0; l < Lanes; l++) begin : g_checks
    if (l > 0) begin : g_step
      step_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) following && !start_at[l] |-> phase[l]
          == phase[l-1] + freq_i)
      else $error("zq_nco: lane %0d is not one step past lane %0d", l, l - 1);
    end

    restart_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) steady && start_at[l] |-> phase[l] ==
        phase_i)
    else $error("zq_nco: lane %0d did not restart at PHASE", l);

  end

  // Stages 2 and 3 against the candidates formed from the whole products.
  localparam int unsigned CheckProductW = OffsetW + ValueW + 1;
  localparam int unsigned CheckFixW = CheckProductW - ProductShift;
  localparam int unsigned CheckSumW = ZqLoW + 1;
  localparam logic signed [CheckProductW-1:0] CheckRound = 1 <<< (ProductShift - 1);
  localparam logic signed [CheckSumW-1:0] LoMax = (1 <<< (ZqLoW - 1)) - 1;
  localparam logic signed [CheckSumW-1:0] LoMin = -LoMax;

  for (genvar l = 0; l < Lanes; l++) begin : g_check_value
    logic signed [CheckProductW-1:0] sin_product, cos_product;
    logic signed [CheckFixW-1:0] sin_fix2_q, cos_fix2_q;
    logic [ValueW-1:0] sin2_q, cos2_q;
    logic [1:0] quadrant2_q;
    logic signed [CheckSumW-1:0] sin_value, cos_value;
    logic signed [CheckSumW-1:0] candidate[Candidates];
    logic signed [ZqLoW-1:0] expect_cos_q, expect_neg_sin_q;

    logic signed [OffsetW-1:0] offset;

    assign offset = {offset_high1_q[l][0][0], offset_low1_q[l][0][0]};
    assign sin_product = offset * $signed({1'b0, cos1_q[l]});
    assign cos_product = offset * $signed({1'b0, sin1_q[l]});

    always_ff @(posedge clk_i) begin
      sin_fix2_q <= CheckFixW'((sin_product + CheckRound) >>> ProductShift);
      cos_fix2_q <= CheckFixW'((cos_product + CheckRound) >>> ProductShift);
      sin2_q <= sin1_q[l];
      cos2_q <= cos1_q[l];
      quadrant2_q <= quadrant1_q[l];
      expect_cos_q <= ZqLoW'(candidate[quadrant2_q+2'd1]);
      expect_neg_sin_q <= ZqLoW'(candidate[quadrant2_q+2'd2]);
    end

    assign sin_value = CheckSumW'($signed({1'b0, sin2_q}));
    assign cos_value = CheckSumW'($signed({1'b0, cos2_q}));
    assign candidate[0] = sin_value + CheckSumW'(sin_fix2_q);
    assign candidate[1] = cos_value - CheckSumW'(cos_fix2_q);
    assign candidate[2] = -sin_value - CheckSumW'(sin_fix2_q);
    assign candidate[3] = -cos_value + CheckSumW'(cos_fix2_q);

    for (genvar k = 0; k < Candidates; k++) begin : g_range
      in_range_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
          candidate[k]
      ) |-> candidate[k] >= LoMin && candidate[k] <= LoMax)
      else $error("zq_nco: lane %0d, candidate %0d outside +-32767", l, k);
    end

    output_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        {expect_cos_q, expect_neg_sin_q}
    ) |-> cos_o[l] == expect_cos_q && neg_sin_o[l] == expect_neg_sin_q)
    else $error("zq_nco: lane %0d, split sums disagree with the whole products", l);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
