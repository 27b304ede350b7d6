// Decimating integrator of one feedline: boxcar sums of the mixed samples of every tone.
module zq_integrator
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgAdc
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  zq_mix_word_t  mix_i,
    input  zq_word_ctrl_t ctrl_early_i,  // control of the word a cycle ahead of mix_i
    input  zq_word_ctrl_t ctrl_i,
    output logic          box_valid_o,
    output zq_boxcar_t    box_o
);

  if (ZqIntegratorLatency != 1) begin : g_bad_latency
    $error("zq_integrator: built for ZqIntegratorLatency = 1");
  end

  // LANE SPLIT
  // Lanes up to the close lane finish the closing boxcar and later lanes begin the next one. The
  // closing boxcar leaves out the running sum only when it is the first of a window starting in
  // this word, and the next boxcar takes it only when nothing starts or closes here.
  typedef struct packed {
    logic [ZqWordLanes-1:0] head_lanes;
    logic [ZqWordLanes-1:0] tail_lanes;
    logic head_keep;
    logic tail_keep;
    logic close;
  } lane_split_t;

  function automatic lane_split_t split_lanes(logic [ZqWordLanes-1:0] lane_valid, logic start,
                                              logic [1:0] start_lane, logic close,
                                              logic [1:0] close_lane);
    lane_split_t split;
    for (int unsigned lane = 0; lane < ZqWordLanes; lane++) begin
      split.head_lanes[lane] = lane_valid[lane] && close && (lane <= 32'(close_lane));
      split.tail_lanes[lane] = lane_valid[lane] && !(close && (lane <= 32'(close_lane)));
    end
    split.head_keep = !(start && (start_lane <= close_lane));
    split.tail_keep = !close && !start;
    split.close = close;
    return split;
  endfunction

  // The split is decoded a cycle ahead, and the low and high half of every tone's I and Q sums
  // register a copy of their own, which synthesis must not join. One shared register drove all
  // eight tones' sums and missed the clock.
  localparam int unsigned Parts = 2;  // 0 for I, 1 for Q
  localparam int unsigned Halves = 2;  // bits below LowW, and the rest
  localparam int unsigned Copies = ZqTones * Parts * Halves;
  localparam int unsigned LowW = ZqBoxW / 2;

  // as the reset control decodes
  localparam lane_split_t SplitIdle = split_lanes('0, 1'b0, '0, 1'b0, '0);

  // The boxcar fields are taken from ctrl_i, with the sums.
  logic unused_early;
  assign unused_early = ^{ctrl_early_i.boxcar, ctrl_early_i.last, ctrl_early_i.bank};

  lane_split_t split_next;

  assign split_next = split_lanes(
      ctrl_early_i.lane_valid,
      ctrl_early_i.start,
      ctrl_early_i.start_lane,
      ctrl_early_i.close,
      ctrl_early_i.close_lane
  );

  (* keep *) lane_split_t [ZqTones-1:0][Parts-1:0][Halves-1:0] split_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q <= {Copies{SplitIdle}};
    end else begin
      split_q <= {Copies{split_next}};
    end
  end

  // SUMS
  // Each sum takes the four lanes and a base. They are reduced to two rows by full adders, and the
  // two rows are added by a split add, which keeps the carry chain short enough for the late
  // window control.
  localparam int unsigned Terms = ZqWordLanes + 1;

  typedef logic [ZqBoxW-1:0] box_word_t;

  function automatic box_word_t carry_row(box_word_t a, box_word_t b, box_word_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // Bit b of a term is taken by the copy of its half.
  function automatic box_word_t lane_term(logic [ZqMixW-1:0] sample, logic [Halves-1:0] taken);
    box_word_t term;
    term = '0;
    for (int unsigned b = 0; b < ZqMixW; b++) begin
      term[b] = taken[b>=LowW] && sample[b];
    end
    term[ZqMixW-1] = !term[ZqMixW-1];
    return term;
  endfunction

  function automatic box_word_t base_term(box_word_t acc, logic [Halves-1:0] keep);
    box_word_t term;
    for (int unsigned b = 0; b < ZqBoxW; b++) begin
      term[b] = keep[b>=LowW] && acc[b];
    end
    return term;
  endfunction

  zq_box_t [ZqTones-1:0] acc_q;
  zq_box_t [ZqTones-1:0] box_sum;
  zq_box_t [ZqTones-1:0] tail_sum;

  for (genvar tone = 0; tone < ZqTones; tone++) begin : g_tone
    box_word_t head[Parts], tail[Parts];
    box_word_t box_q[Parts];

    for (genvar part = 0; part < Parts; part++) begin : g_part
      lane_split_t [Halves-1:0] split;
      logic [Halves-1:0] head_keep, tail_keep, close;
      box_word_t head_term[Terms], tail_term[Terms];
      box_word_t head_sum1, head_carry1, head_sum2, head_carry2, head_sum3, head_carry3;
      box_word_t tail_sum1, tail_carry1, tail_sum2, tail_carry2, tail_sum3, tail_carry3;

      assign split = split_q[tone][part];

      for (genvar half = 0; half < Halves; half++) begin : g_half
        assign head_keep[half] = split[half].head_keep;
        assign tail_keep[half] = split[half].tail_keep;
        assign close[half] = split[half].close;
      end

      // A lane enters with its sign bit flipped and no extension, and a lane left out as 2^15, so
      // that every lane is 2^15 too large. The four excess, -2^17 modulo 2^22, fill the free upper
      // bits of lane 0.
      for (genvar lane = 0; lane < ZqWordLanes; lane++) begin : g_lane
        logic [ZqMixW-1:0] sample;
        logic [ZqBoxW-1:0] excess;
        logic [Halves-1:0] head_taken, tail_taken;

        assign sample = (part == 0) ? mix_i[tone][lane].i : mix_i[tone][lane].q;
        assign excess = (lane == 0) ? ~((ZqBoxW'(1) << (ZqMixW + 1)) - 1'b1) : '0;

        for (genvar half = 0; half < Halves; half++) begin : g_half
          assign head_taken[half] = split[half].head_lanes[lane];
          assign tail_taken[half] = split[half].tail_lanes[lane];
        end

        assign head_term[lane] = excess | lane_term(sample, head_taken);
        assign tail_term[lane] = excess | lane_term(sample, tail_taken);
      end

      if (part == 0) begin : g_base_i
        assign head_term[Terms-1] = base_term(acc_q[tone].i, head_keep);
        assign tail_term[Terms-1] = base_term(acc_q[tone].i, tail_keep);
      end else begin : g_base_q
        assign head_term[Terms-1] = base_term(acc_q[tone].q, head_keep);
        assign tail_term[Terms-1] = base_term(acc_q[tone].q, tail_keep);
      end

      // five terms to two rows
      assign head_sum1   = head_term[0] ^ head_term[1] ^ head_term[2];
      assign head_carry1 = carry_row(head_term[0], head_term[1], head_term[2]);
      assign head_sum2   = head_sum1 ^ head_carry1 ^ head_term[3];
      assign head_carry2 = carry_row(head_sum1, head_carry1, head_term[3]);
      assign head_sum3   = head_sum2 ^ head_carry2 ^ head_term[4];
      assign head_carry3 = carry_row(head_sum2, head_carry2, head_term[4]);

      assign tail_sum1   = tail_term[0] ^ tail_term[1] ^ tail_term[2];
      assign tail_carry1 = carry_row(tail_term[0], tail_term[1], tail_term[2]);
      assign tail_sum2   = tail_sum1 ^ tail_carry1 ^ tail_term[3];
      assign tail_carry2 = carry_row(tail_sum1, tail_carry1, tail_term[3]);
      assign tail_sum3   = tail_sum2 ^ tail_carry2 ^ tail_term[4];
      assign tail_carry3 = carry_row(tail_sum2, tail_carry2, tail_term[4]);

      zq_split_add #(
          .Width(ZqBoxW),
          .LowW (LowW)
      ) u_head_add (
          .a_i    (head_sum3),
          .b_i    (head_carry3),
          .carry_i(1'b0),
          .sum_o  (head[part])
      );

      zq_split_add #(
          .Width(ZqBoxW),
          .LowW (LowW)
      ) u_tail_add (
          .a_i    (tail_sum3),
          .b_i    (tail_carry3),
          .carry_i(1'b0),
          .sum_o  (tail[part])
      );

      // Each half of the closing boxcar loads by the close of its own copy.
      always_ff @(posedge clk_i) begin
        if (close[0]) begin
          box_q[part][LowW-1:0] <= head[part][LowW-1:0];
        end
        if (close[1]) begin
          box_q[part][ZqBoxW-1:LowW] <= head[part][ZqBoxW-1:LowW];
        end
      end
    end

    assign box_sum[tone].i  = box_q[0];
    assign box_sum[tone].q  = box_q[1];
    assign tail_sum[tone].i = tail[0];
    assign tail_sum[tone].q = tail[1];
  end

  // The running sums are not reset: the first boxcar of a window never reads them. They load every
  // cycle, because a word without window lanes, start or close gives the running sum unchanged.
  always_ff @(posedge clk_i) begin
    acc_q <= tail_sum;
  end

  // BOXCAR OUTPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      box_valid_o <= 1'b0;
    end else begin
      box_valid_o <= ctrl_i.close;
    end
  end

  logic [ZqBoxcarsW-1:0] boxcar_q;
  logic last_q;
  logic bank_q;

  always_ff @(posedge clk_i) begin
    if (ctrl_i.close) begin
      boxcar_q <= ctrl_i.boxcar;
      last_q   <= ctrl_i.last;
      bank_q   <= ctrl_i.bank;
    end
  end

  assign box_o = '{boxcar: boxcar_q, last: last_q, bank: bank_q, sum: box_sum};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.build == ZqBuildAdc)
    else $fatal(1, "zq_integrator: used in a non-ADC build");
  end

  // Samples summed into the open boxcar, and into the closing one.
  lane_split_t check_split;
  logic [ZqWordLanes-1:0] head_lanes;
  logic [ZqWordLanes-1:0] tail_lanes;
  logic head_keep;
  logic tail_keep;
  logic load;

  assign check_split = split_lanes(
      ctrl_i.lane_valid, ctrl_i.start, ctrl_i.start_lane, ctrl_i.close, ctrl_i.close_lane
  );
  assign head_lanes = check_split.head_lanes;
  assign tail_lanes = check_split.tail_lanes;
  assign head_keep = check_split.head_keep;
  assign tail_keep = check_split.tail_keep;
  assign load = check_split.close || ctrl_i.start || (ctrl_i.lane_valid != '0);

  localparam int unsigned CheckCountW = $clog2(ZqDecimMax + ZqWordLanes + 1);
  logic [CheckCountW-1:0] check_count_q;
  logic [CheckCountW-1:0] check_head_count;
  logic [CheckCountW-1:0] check_tail_count;

  always_comb begin
    check_head_count = head_keep ? check_count_q : '0;
    check_tail_count = tail_keep ? check_count_q : '0;
    for (int unsigned lane = 0; lane < ZqWordLanes; lane++) begin
      check_head_count += CheckCountW'(head_lanes[lane]);
      check_tail_count += CheckCountW'(tail_lanes[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_count_q <= '0;
    end else if (load) begin
      check_count_q <= check_tail_count;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_split_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni) split_q == {Copies{check_split}})
  else $error("zq_integrator: a split copy disagrees with the word control");

  a_start_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_i.start |-> ctrl_i.lane_valid[ctrl_i.start_lane])
  else $error("zq_integrator: window starts at a lane outside it");

  a_close_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_i.close |-> ctrl_i.lane_valid[ctrl_i.close_lane])
  else $error("zq_integrator: boxcar closes at a lane outside the window");

  a_first_boxcar_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_i.close && !head_keep |-> ctrl_i.start_lane == 2'd0 && ctrl_i.close_lane == 2'd3)
  else $error("zq_integrator: first boxcar closes in its start word with D above 4");

  a_boxcar_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_i.close |-> check_head_count >= CheckCountW'(ZqDecimMin) &&
      check_head_count <= CheckCountW'(ZqDecimMax))
  else $error("zq_integrator: boxcar of %0d samples", check_head_count);

  a_open_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_count_q <= CheckCountW'(ZqDecimMax))
  else $error("zq_integrator: open boxcar past the largest D");

  a_box_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) box_valid_o |-> !$isunknown(box_o))
  else $error("zq_integrator: unknown boxcar sum");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
