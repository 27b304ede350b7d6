// Record join of one feedline: window records wait for their result, OVERRUN records fill gaps.
module zq_record_join
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgAdc
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              rec_valid_i,
    // I and Q of a tagged record are replaced here, so they are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  zq_record_t        rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              desc_valid_i,
    input  zq_window_desc_t   desc_i,
    input  logic              res_valid_i,
    input  zq_window_result_t res_i,
    input  logic              merge_pop_i,
    output logic              lane_valid_o,
    output zq_record_t        lane_rec_o,
    output logic              busy_o
);

  localparam int unsigned RecordCntW = $clog2(ZqJoinRecordDepth + 1);
  localparam int unsigned OverrunCntW = $clog2(ZqJoinOverrunDepth + 1);
  localparam int unsigned WindowCntW = $clog2(ZqJoinWindowDepth + 1);
  localparam int unsigned LaneCntW = $clog2(ZqMergeDepth + 1);
  localparam int unsigned IqW = 2 * ZqSampleW;
  localparam int unsigned BodyW = $bits(zq_record_t) - IqW;

  // RECORD BODY
  // I and Q lead the record, and the FIFOs store the rest of it.
  typedef logic [BodyW-1:0] rec_body_t;

  // Elaboration only: no line coverage.
  /* verilator coverage_off */
  function automatic bit iq_lead();
    zq_record_t probe;
    probe   = '0;
    probe.i = '1;
    probe.q = '1;
    return probe == zq_record_t'({{IqW{1'b1}}, {BodyW{1'b0}}});
  endfunction
  /* verilator coverage_on */

  function automatic zq_record_t with_iq(rec_body_t body, zq_sample_t i, zq_sample_t q);
    zq_record_t rec;
    rec   = zq_record_t'({{IqW{1'b0}}, body});
    rec.i = i;
    rec.q = q;
    return rec;
  endfunction

  if (!iq_lead()) begin : g_bad_layout
    $error("zq_record_join: I and Q must be the leading fields of zq_record_t");
  end

  rec_body_t rec_body;
  assign rec_body = rec_i[BodyW-1:0];

  if (Cfg.build != ZqBuildAdc) begin : g_bad_build
    $error("zq_record_join: the join belongs to the ADC build only");
  end

  if (ZqJoinLatency != 1) begin : g_bad_latency
    $error(
        "zq_record_join: the first record enters one cycle after the result, the package says %0d",
        ZqJoinLatency
    );
  end

  // INPUT SORTING
  logic window_push, overrun_arrive;

  assign window_push = rec_valid_i && !rec_i.overrun;
  assign overrun_arrive = rec_valid_i && rec_i.overrun;

  // WINDOW DESCRIPTORS
  logic desc_ready, desc_pending, desc_pop;
  zq_window_desc_t desc_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WindowCntW-1:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  zq_fifo #(
      .T    (zq_window_desc_t),
      .Depth(ZqJoinWindowDepth)
  ) u_desc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (desc_valid_i),
      .in_ready_o (desc_ready),
      .in_data_i  (desc_i),
      .out_valid_o(desc_pending),
      .out_ready_i(desc_pop),
      .out_data_o (desc_head),
      .count_o    (desc_count)
  );

  assign desc_pop = res_valid_i;

  // WINDOW RECORDS
  logic window_ready, window_head_valid, window_pop;
  rec_body_t window_body;
  // Only the tone and the bank of the head record are read from this view.
  /* verilator lint_off UNUSEDSIGNAL */
  zq_record_t window_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RecordCntW-1:0] window_count;

  zq_fifo #(
      .T    (rec_body_t),
      .Depth(ZqJoinRecordDepth)
  ) u_window_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (window_push),
      .in_ready_o (window_ready),
      .in_data_i  (rec_body),
      .out_valid_o(window_head_valid),
      .out_ready_i(window_pop),
      .out_data_o (window_body),
      .count_o    (window_count)
  );

  // BURST OF A WINDOW
  // The result is used as it arrives for the first record and from res_q for the rest.
  logic [ZqToneCountW-1:0] burst_left_q, burst_left_d;
  zq_window_result_t res_q, burst_res;
  logic window_enter;

  always_comb begin
    burst_left_d = burst_left_q;
    window_enter = 1'b0;
    if (res_valid_i) begin
      window_enter = desc_head.records != '0;
      if (window_enter) burst_left_d = desc_head.records - ZqToneCountW'(1);
    end else if (burst_left_q != '0) begin
      window_enter = 1'b1;
      burst_left_d = burst_left_q - ZqToneCountW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_left_q <= '0;
    end else begin
      burst_left_q <= burst_left_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_valid_i) begin
      res_q <= res_i;
    end
  end

  assign burst_res  = res_valid_i ? res_i : res_q;
  assign window_pop = window_enter;

  // LANE OCCUPANCY
  // A record counts from the cycle before it enters the lane until the cycle the merge takes it.
  logic [LaneCntW-1:0] lane_count_q;
  logic lane_enter, overrun_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_count_q <= '0;
    end else begin
      lane_count_q <= lane_count_q + LaneCntW'(lane_enter) - LaneCntW'(merge_pop_i);
    end
  end

  assign overrun_room = lane_count_q < LaneCntW'(ZqMergeOverrunLimit);

  // OVERRUN RECORDS
  // An arriving record bypasses the FIFO when the FIFO is empty and the next cycle is free.
  logic overrun_ready, overrun_head_valid, overrun_pop, overrun_push, overrun_bypass;
  logic overrun_enter;
  rec_body_t overrun_body;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OverrunCntW-1:0] overrun_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign overrun_pop = !window_enter && overrun_room && overrun_head_valid;
  assign overrun_bypass = !window_enter && overrun_room && !overrun_head_valid && overrun_arrive;
  assign overrun_push = overrun_arrive && !overrun_bypass;
  assign overrun_enter = overrun_pop || overrun_bypass;

  zq_fifo #(
      .T    (rec_body_t),
      .Depth(ZqJoinOverrunDepth)
  ) u_overrun_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (overrun_push),
      .in_ready_o (overrun_ready),
      .in_data_i  (rec_body),
      .out_valid_o(overrun_head_valid),
      .out_ready_i(overrun_pop),
      .out_data_o (overrun_body),
      .count_o    (overrun_count)
  );

  // LANE INPUT REGISTER
  logic lane_valid_q;
  zq_record_t lane_rec_q, enter_rec;
  logic [ZqToneW-1:0] tone;

  assign window_head = with_iq(window_body, '0, '0);
  assign tone = window_head.channel[ZqToneW-1:0];

  always_comb begin
    if (window_enter) begin
      enter_rec = with_iq(window_body, burst_res.tone[tone].i, burst_res.tone[tone].q);
    end else begin
      enter_rec = with_iq(overrun_head_valid ? overrun_body : rec_body, '0, '0);
    end
  end

  assign lane_enter = window_enter || overrun_enter;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= 1'b0;
    end else begin
      lane_valid_q <= lane_enter;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_enter) begin
      lane_rec_q <= enter_rec;
    end
  end

  assign lane_valid_o = lane_valid_q;
  assign lane_rec_o = lane_rec_q;

  assign busy_o = rec_valid_i || desc_valid_i || desc_pending || window_head_valid ||
      overrun_head_valid || (burst_left_q != '0) || lane_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ZqToneW-1:0] last_tone_q;

  always_ff @(posedge clk_i) begin
    if (window_enter) begin
      last_tone_q <= tone;
    end
  end

  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  result_has_desc_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i |-> desc_pending)
  else $error("window result without a window descriptor");

  records_present_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_i && desc_pending |-> window_count >= RecordCntW'(desc_head.records))
  else $error("window result with %0d of its %0d records tagged", window_count, desc_head.records);

  result_after_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i |-> burst_left_q == '0)
  else $error("window result while the previous window's records still enter");

  result_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid_i && desc_pending |-> res_i.bank == desc_head.bank)
  else $error("window result of bank %0d for a descriptor of bank %0d", res_i.bank, desc_head.bank);

  record_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_enter && window_head_valid |-> window_head.bank == burst_res.bank)
  else
    $error("window record of bank %0d with a result of bank %0d", window_head.bank, burst_res.bank);

  tone_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_enter && !res_valid_i |-> tone > last_tone_q)
  else $error("window record of tone %0d after tone %0d", tone, last_tone_q);

  desc_records_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_i |-> desc_i.records <= ZqToneCountW'(ZqTones))
  else $error("window descriptor of %0d records", desc_i.records);

  desc_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_valid_i |-> desc_ready)
  else $error("window descriptor FIFO overflow");

  window_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_push |-> window_ready)
  else $error("window record FIFO overflow");

  overrun_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overrun_push |-> overrun_ready)
  else $error("OVERRUN record FIFO overflow");

  lane_count_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_count_q <= LaneCntW'(ZqMergeDepth))
  else $error("%0d records of the lane ahead of the merge output", lane_count_q);

  lane_count_pop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_pop_i |-> lane_count_q != '0)
  else $error("merge took a record of the lane with none counted");

  overrun_enter_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      overrun_enter |-> lane_count_q < LaneCntW'(ZqMergeOverrunLimit))
  else $error("OVERRUN record entered with %0d records of the lane ahead", lane_count_q);

  overrun_status_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      overrun_arrive && !rec_i.swap_late |-> rec_i.status inside {ZqStOverrun, ZqStUnmapped})
  else $error("OVERRUN-trigger record with status %0d", rec_i.status);

  inputs_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rec_valid_i, desc_valid_i, res_valid_i, merge_pop_i}
  ))
  else $error("unknown valid input");

  record_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_i |-> !$isunknown(
      {rec_i.overrun, rec_i.status, rec_i.bank, rec_i.channel}
  ))
  else $error("record with unknown control fields");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
