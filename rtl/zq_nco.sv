// Oscillator of one tone: cosine and negated sine of four phases per clock, four register stages.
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
  localparam int unsigned Restarts = Lanes + 1;  // PHASE + j FREQ for j = 0 .. Lanes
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
  localparam int unsigned ProductW = OffsetW + ValueW + 1;
  localparam int unsigned ProductShift = 20;
  localparam int unsigned FixW = ProductW - ProductShift;
  localparam int unsigned SumW = ZqLoW + 1;
  localparam int unsigned Candidates = 4;

  localparam logic signed [RadW-1:0] RadPerStep = 16'sd25736;  // pi 2^13
  localparam logic signed [OffsetProductW-1:0] OffsetRound = 1 <<< (OffsetShift - 1);
  localparam logic signed [ProductW-1:0] ProductRound = 1 <<< (ProductShift - 1);

  if (ZqPhaseW != QuadrantLsb + 2 || IndexLsb + IndexW != QuadrantLsb || FracLsb + FracW != IndexLsb)
  begin : g_bad_phase
    $error("zq_nco: phase fields do not tile the phase word");
  end

  // DERIVED MULTIPLES
  // FREQ and PHASE change only while the feedline is idle, so their multiples are registered and
  // follow a change one cycle later.
  logic [ZqPhaseW-1:0] freq_q, freq3_q;
  logic [ZqPhaseW-1:0] restart_q[Restarts];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q <= '0;
      freq3_q <= '0;
      restart_q <= '{default: '0};
    end else begin
      freq_q <= freq_i;
      freq3_q <= freq_i + (freq_i << 1);
      restart_q[0] <= phase_i;
      restart_q[1] <= phase_i + freq_i;
      restart_q[2] <= phase_i + (freq_i << 1);
      restart_q[3] <= phase_i + freq_i + (freq_i << 1);
      restart_q[4] <= phase_i + (freq_i << 2);
    end
  end

  // STAGE 1: PHASE ACCUMULATOR
  // The accumulator holds the phase of lane 0 of the word at the input. From the start lane on,
  // a window's first word takes the phases from PHASE, and the lanes before it keep running.
  logic [ZqPhaseW-1:0] base_q, base_next;
  logic [ZqPhaseW-1:0] lane_step[Lanes];
  logic [ZqPhaseW-1:0] phase[Lanes];
  logic [ZqPhaseW-1:0] phase1_q[Lanes];
  logic [Lanes-1:0] restart;  // lanes from the start lane on

  assign lane_step[0] = '0;
  assign lane_step[1] = freq_q;
  assign lane_step[2] = freq_q << 1;
  assign lane_step[3] = freq3_q;
  assign restart = start_i ? {Lanes{1'b1}} << start_lane_i : '0;

  for (genvar l = 0; l < Lanes; l++) begin : g_phase
    logic [2:0] offset;

    assign offset   = 3'(l) - 3'(start_lane_i);
    assign phase[l] = restart[l] ? restart_q[offset] : base_q + lane_step[l];
  end

  assign base_next = start_i ? restart_q[3'(Lanes)-3'(start_lane_i)] : base_q + (freq_q << 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else begin
      base_q <= base_next;
    end
  end

  always_ff @(posedge clk_i) begin
    phase1_q <= phase;
  end

  // STAGE 2: TABLE LOOKUP AND PHASE OFFSET
  logic signed [OffsetW-1:0] offset2_q[Lanes];
  logic [ValueW-1:0] sin2_q[Lanes], cos2_q[Lanes];
  logic [1:0] quadrant2_q[Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_lookup
    logic [IndexW-1:0] index;
    logic signed [FracW-1:0] frac;  // u, from the table point
    logic signed [OffsetProductW-1:0] offset_product;
    logic [ValueW-1:0] table_sin, table_cos;

    assign index = phase1_q[l][IndexLsb+:IndexW];
    assign frac = {!phase1_q[l][IndexLsb-1], phase1_q[l][FracLsb+:FracW-1]};
    assign offset_product = frac * RadPerStep;

    zq_nco_table u_table (
        .index_i(index),
        .sin_o  (table_sin),
        .cos_o  (table_cos)
    );

    always_ff @(posedge clk_i) begin
      offset2_q[l] <= OffsetW'((offset_product + OffsetRound) >>> OffsetShift);
      sin2_q[l] <= table_sin;
      cos2_q[l] <= table_cos;
      quadrant2_q[l] <= phase1_q[l][QuadrantLsb+:2];
    end
  end

  // STAGE 3: INTERPOLATION PRODUCTS
  logic signed [FixW-1:0] sin_fix3_q[Lanes], cos_fix3_q[Lanes];
  logic [ValueW-1:0] sin3_q[Lanes], cos3_q[Lanes];
  logic [1:0] quadrant3_q[Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_product
    logic signed [ProductW-1:0] sin_product, cos_product;

    assign sin_product = offset2_q[l] * $signed({1'b0, cos2_q[l]});
    assign cos_product = offset2_q[l] * $signed({1'b0, sin2_q[l]});

    always_ff @(posedge clk_i) begin
      sin_fix3_q[l] <= FixW'((sin_product + ProductRound) >>> ProductShift);
      cos_fix3_q[l] <= FixW'((cos_product + ProductRound) >>> ProductShift);
      sin3_q[l] <= sin2_q[l];
      cos3_q[l] <= cos2_q[l];
      quadrant3_q[l] <= quadrant2_q[l];
    end
  end

  // STAGE 4: QUADRANT
  // The candidates sq, cq, -sq, -cq are the sine of quadrants 0 to 3 in turn, so the cosine of
  // quadrant q is candidate q + 1 and the negated sine candidate q + 2. The clamp to +-32767 is
  // left out because sq and cq lie in 0 to 32767 at every table point and offset, which the table
  // generator checks.
  logic signed [ZqLoW-1:0] cos4_q[Lanes], neg_sin4_q[Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_quadrant
    logic signed [SumW-1:0] sin_value, cos_value;
    logic signed [SumW-1:0] candidate[Candidates];
    logic [1:0] cos_pick, neg_sin_pick;

    assign sin_value = SumW'($signed({1'b0, sin3_q[l]}));
    assign cos_value = SumW'($signed({1'b0, cos3_q[l]}));
    assign candidate[0] = sin_value + SumW'(sin_fix3_q[l]);
    assign candidate[1] = cos_value - SumW'(cos_fix3_q[l]);
    assign candidate[2] = -sin_value - SumW'(sin_fix3_q[l]);
    assign candidate[3] = -cos_value + SumW'(cos_fix3_q[l]);
    assign cos_pick = quadrant3_q[l] + 2'd1;
    assign neg_sin_pick = quadrant3_q[l] + 2'd2;

    always_ff @(posedge clk_i) begin
      cos4_q[l] <= ZqLoW'(candidate[cos_pick]);
      neg_sin4_q[l] <= ZqLoW'(candidate[neg_sin_pick]);
    end
  end

  assign cos_o = cos4_q;
  assign neg_sin_o = neg_sin4_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic signed [SumW-1:0] LoMax = (1 <<< (ZqLoW - 1)) - 1;
  localparam logic signed [SumW-1:0] LoMin = -LoMax;

  // The phase checks hold only while FREQ and PHASE stay put, and they do once the reset is past.
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  logic [2:0] steady_q;
  logic steady;
  logic [ZqPhaseW-1:0] last_phase;

  assign last_phase = phase1_q[Lanes-1];

  assign steady = &steady_q && (freq_i == freq_q) && (phase_i == restart_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steady_q <= '0;
    end else begin
      steady_q <= {steady_q[1:0], (freq_i == freq_q) && (phase_i == restart_q[0])};
    end
  end

  // Each word continues the phase of the one before, unless a window starts at its lane 0.
  phase_continuous_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) steady && !(start_i && start_lane_i == '0)
      |=> phase1_q[0] == $past(
      last_phase
  ) + freq_q)
  else $error("zq_nco: lane 0 does not continue the previous word's phase");

  for (genvar l = 0; l < Lanes; l++) begin : g_checks
    if (l > 0) begin : g_step
      step_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) steady && !(start_i && start_lane_i
          == 2'(l)) |=> phase1_q[l] == phase1_q[l-1] + freq_q)
      else $error("zq_nco: lane %0d is not one step past lane %0d", l, l - 1);
    end

    restart_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) steady && start_i && start_lane_i
        == 2'(l) |=> phase1_q[l] == phase_i)
    else $error("zq_nco: lane %0d did not restart at PHASE", l);

    for (genvar k = 0; k < Candidates; k++) begin : g_range
      in_range_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
          g_quadrant[l].candidate[k]
      ) |-> g_quadrant[l].candidate[k] inside {[LoMin : LoMax]})
      else $error("zq_nco: lane %0d, candidate %0d outside +-32767", l, k);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
