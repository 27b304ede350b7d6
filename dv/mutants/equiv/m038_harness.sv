// Kernel filter and its m038 mutant side by side, on a boxcar stream that keeps the window rules.
module m038_harness
  import zq_pkg::*;
#(
    localparam int unsigned Banks = 2
) (
    input logic                                                              clk_i,
    input logic                                                              rst_ni,
    input zq_word_ctrl_t                                                     ctrl_i,
    input logic                                                              box_valid_i,
    input zq_boxcar_t                                                        box_i,
    input logic          [     Banks-1:0][ZqKernelLenW-1:0]                  kernel_len_i,
    input logic          [     Banks-1:0][     ZqTones-1:0][ZqOutShiftW-1:0] out_shift_i,
    input logic                                                              fw_req_i,
    input logic                                                              fw_we_i,
    input logic                                                              fw_bank_i,
    input logic          [ZqTapAddrW-1:0]                                    fw_tap_i,
    input logic          [   ZqToneW-1:0]                                    fw_tone_i,
    input zq_tap_t                                                           fw_wdata_i
);

  // B x D is at least ZqWindowMin with D at most ZqDecimMax.
  localparam int unsigned MinBoxcars = (ZqWindowMin + ZqDecimMax - 1) / ZqDecimMax;

  // DESIGN AND MUTANT
  logic gold_fw_done, gate_fw_done;
  zq_tap_t gold_fw_rdata, gate_fw_rdata;
  logic gold_res_valid, gate_res_valid;
  zq_window_result_t gold_res, gate_res;

  zq_kernel_filter u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctrl_i      (ctrl_i),
      .box_valid_i (box_valid_i),
      .box_i       (box_i),
      .kernel_len_i(kernel_len_i),
      .out_shift_i (out_shift_i),
      .fw_req_i    (fw_req_i),
      .fw_we_i     (fw_we_i),
      .fw_bank_i   (fw_bank_i),
      .fw_tap_i    (fw_tap_i),
      .fw_tone_i   (fw_tone_i),
      .fw_wdata_i  (fw_wdata_i),
      .fw_done_o   (gold_fw_done),
      .fw_rdata_o  (gold_fw_rdata),
      .res_valid_o (gold_res_valid),
      .res_o       (gold_res)
  );

  zq_kernel_filter_mutant u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctrl_i      (ctrl_i),
      .box_valid_i (box_valid_i),
      .box_i       (box_i),
      .kernel_len_i(kernel_len_i),
      .out_shift_i (out_shift_i),
      .fw_req_i    (fw_req_i),
      .fw_we_i     (fw_we_i),
      .fw_bank_i   (fw_bank_i),
      .fw_tap_i    (fw_tap_i),
      .fw_tone_i   (fw_tone_i),
      .fw_wdata_i  (fw_wdata_i),
      .fw_done_o   (gate_fw_done),
      .fw_rdata_o  (gate_fw_rdata),
      .res_valid_o (gate_res_valid),
      .res_o       (gate_res)
  );

  // START IN RESET
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  // WINDOW TRACKING
  logic [ZqBoxcarsW-1:0] next_boxcar_q;  // zero between windows
  logic window_bank_q;
  zq_boxcar_t box_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_boxcar_q <= '0;
    end else if (box_valid_i) begin
      next_boxcar_q <= box_i.last ? '0 : box_i.boxcar + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    box_q <= box_i;
    if (box_valid_i && box_i.boxcar == '0) begin
      window_bank_q <= box_i.bank;
    end
  end

  // BOXCAR STREAM
  // The integrator clears its valid in reset, and the first boxcar after reset opens a window.
  // Its sums and control change only with a valid.
  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    if (!rst_ni) begin
      assume (!box_valid_i);
    end
    if (box_valid_i) begin
      assume (box_i.boxcar == next_boxcar_q);
    end
    if (box_valid_i && box_i.last) begin
      assume (32'(box_i.boxcar) >= MinBoxcars - 1);
    end
    if (box_valid_i && box_i.boxcar != '0) begin
      assume (box_i.bank == window_bank_q);
    end
    if (!box_valid_i) begin
      assume (box_i == box_q);
    end
  end

  // OUTPUTS
  // The result bank is defined only with its valid.
  always_comb begin
    assert (gold_res_valid == gate_res_valid);
    assert (gold_res.tone == gate_res.tone);
    assert (!gold_res_valid || gold_res.bank == gate_res.bank);
    assert (gold_fw_done == gate_fw_done);
    assert (gold_fw_rdata == gate_fw_rdata);
  end

  // Inside a window the boxcar last seen belongs to it. The induction needs this as a lemma.
  always_comb begin
    if (next_boxcar_q != '0) begin
      assert (box_q.bank == window_bank_q);
    end
  end

endmodule
