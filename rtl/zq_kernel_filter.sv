// Kernel filter: weighted sum of every tone's boxcar sums over a window, one boxcar per clock.
module zq_kernel_filter
  import zq_pkg::*;
#(
    // Unused: one feedline has one layout.
    /* verilator lint_off UNUSEDPARAM */
    parameter zq_cfg_t Cfg = ZqCfgAdc,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned Banks = 2
) (
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    input  zq_word_ctrl_t                                                         ctrl_i,
    input  logic                                                                  box_valid_i,
    input  zq_boxcar_t                                                            box_i,
    input  logic              [     Banks-1:0][ZqKernelLenW-1:0]                  kernel_len_i,
    input  logic              [     Banks-1:0][     ZqTones-1:0][ZqOutShiftW-1:0] out_shift_i,
    input  logic                                                                  fw_req_i,
    input  logic                                                                  fw_we_i,
    input  logic                                                                  fw_bank_i,
    input  logic              [ZqTapAddrW-1:0]                                    fw_tap_i,
    input  logic              [   ZqToneW-1:0]                                    fw_tone_i,
    input  zq_tap_t                                                               fw_wdata_i,
    output logic                                                                  fw_done_o,
    output zq_tap_t                                                               fw_rdata_o,
    output logic                                                                  res_valid_o,
    output zq_window_result_t                                                     res_o
);

  // copies, pieces, low column, mid column, high column, shift
  localparam int unsigned Latency = 6;
  localparam int unsigned LowStage = 2;
  localparam int unsigned MidStage = 3;
  localparam int unsigned HighStage = 4;
  localparam int unsigned OutStage = 5;
  localparam int unsigned FrontLatency = ZqSampleIngressLatency + ZqMixerLatency +
      ZqIntegratorLatency;

  if (FrontLatency + Latency != ZqFeLatency) begin : g_bad_latency
    $error(
        "zq_kernel_filter: the front end adds up to %0d cycles, the package says %0d",
        FrontLatency + Latency,
        ZqFeLatency
    );
  end

  // TAPS
  logic tap_valid;
  zq_kernel_word_t tap;

  zq_kernel_taps u_taps (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctrl_i      (ctrl_i),
      .kernel_len_i(kernel_len_i),
      .tap_valid_o (tap_valid),
      .tap_o       (tap),
      .fw_req_i    (fw_req_i),
      .fw_we_i     (fw_we_i),
      .fw_bank_i   (fw_bank_i),
      .fw_tap_i    (fw_tap_i),
      .fw_tone_i   (fw_tone_i),
      .fw_wdata_i  (fw_wdata_i),
      .fw_done_o   (fw_done_o),
      .fw_rdata_o  (fw_rdata_o)
  );

  // BOXCAR CONTROL
  // Stage n holds the control of the boxcar whose sum entered n cycles ago.
  logic [OutStage:1] valid_q;
  logic first_q;
  logic [OutStage:1] last_q;
  logic [OutStage:1] bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[OutStage-1:1], box_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    first_q <= box_i.boxcar == '0;
    last_q  <= {last_q[OutStage-1:1], box_i.last};
    bank_q  <= {bank_q[OutStage-1:1], box_i.bank};
  end

  // OUTPUT SHIFTS
  // Each boxcar carries the shifts of its bank, for the rounding constant that starts the
  // accumulator and for the final shift.
  logic [ZqTones-1:0][ZqOutShiftW-1:0] shift_q;

  always_ff @(posedge clk_i) begin
    shift_q <= out_shift_i[box_i.bank];
  end

  // WINDOW END
  logic out_valid;
  logic out_q;
  logic out_bank_q;

  assign out_valid = valid_q[OutStage] && last_q[OutStage];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= 1'b0;
    end else begin
      out_q <= out_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid) begin
      out_bank_q <= bank_q[OutStage];
    end
  end

  // TONES
  // The sums are copied out because the formatter cannot parse a select of a field named sum.
  zq_box_t [ZqTones-1:0] box_sums;

  assign box_sums = box_i.sum;

  for (genvar t = 0; t < ZqTones; t++) begin : g_tone
    zq_kernel_tone u_tone (
        .clk_i       (clk_i),
        .box_i       (box_sums[t]),
        .tap_i       (tap[t]),
        .first_i     (first_q),
        .shift_i     (shift_q[t]),
        .low_valid_i (valid_q[LowStage]),
        .mid_valid_i (valid_q[MidStage]),
        .high_valid_i(valid_q[HighStage]),
        .out_valid_i (out_valid),
        .iq_o        (res_o.tone[t])
    );
  end

  assign res_valid_o = out_q;
  assign res_o.bank  = out_bank_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  tap_with_sum_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) box_valid_i == tap_valid)
  else $error("boxcar sum valid %0d but its tap valid %0d", box_valid_i, tap_valid);

  sum_after_close_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) box_valid_i |-> $past(
      ctrl_i.boxcar, ZqMixerLatency + ZqIntegratorLatency
  ) == box_i.boxcar && $past(
      ctrl_i.bank, ZqMixerLatency + ZqIntegratorLatency
  ) == box_i.bank && $past(
      ctrl_i.last, ZqMixerLatency + ZqIntegratorLatency
  ) == box_i.last)
  else $error("boxcar %0d of bank %0d does not match its close", box_i.boxcar, box_i.bank);

  box_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      box_valid_i
  ) && (box_valid_i -> !$isunknown(
      {box_i.boxcar, box_i.last, box_i.bank}
  )))
  else $error("unknown boxcar control");

  result_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      box_valid_i && box_i.last |-> ##(Latency) res_valid_o)
  else $error("window result did not leave %0d cycles after its last boxcar", Latency);

  result_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o |-> $past(
      box_valid_i && box_i.last, Latency
  ))
  else $error("window result without a last boxcar");

  function automatic logic shifts_legal(logic [ZqTones-1:0][ZqOutShiftW-1:0] shifts);
    logic legal;
    legal = 1'b1;
    for (int t = 0; t < ZqTones; t++) begin
      legal &= shifts[t] <= ZqOutShiftW'(ZqOutShiftMax);
    end
    return legal;
  endfunction

  out_shift_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[1] |-> shifts_legal(shift_q))
  else $error("output shift of bank %0d past %0d", bank_q[1], ZqOutShiftMax);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
