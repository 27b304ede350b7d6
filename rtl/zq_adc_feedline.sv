// ADC front end of one feedline: sample ingress, NCO mixers, integrator and kernel filter.
module zq_adc_feedline
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgAdc,
    localparam int unsigned Banks = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input zq_adc_word_t adc_i,
    input logic trig_valid_i,
    input zq_trigger_t trig_i,
    input logic trig_bank_i,
    input logic trig_out_of_range_i,
    input logic trig_swap_late_i,
    output logic trig_ready_o,
    output logic entry_valid_o,
    output zq_trig_entry_t entry_o,
    input logic entry_ready_i,
    output logic res_valid_o,
    output zq_window_result_t res_o,
    input logic [ZqDecimW-1:0] decim_i,
    input logic [ZqBoxcarsW-1:0] boxcars_i,
    input logic [ZqAlignW-1:0] align_i,
    input logic [ZqTones-1:0][ZqPhaseW-1:0] freq_i,
    input logic [ZqTones-1:0][ZqPhaseW-1:0] phase_i,
    input logic [Banks-1:0][ZqKernelLenW-1:0] kernel_len_i,
    input logic [Banks-1:0][ZqTones-1:0][ZqOutShiftW-1:0] out_shift_i,
    input logic fw_req_i,
    input logic fw_we_i,
    input logic fw_bank_i,
    input logic [ZqTapAddrW-1:0] fw_tap_i,
    input logic [ZqToneW-1:0] fw_tone_i,
    input zq_tap_t fw_wdata_i,
    output logic fw_done_o,
    output zq_tap_t fw_rdata_o,
    output logic busy_o,
    output logic [Banks-1:0] bank_busy_o
);

  localparam int unsigned MaxFeLatency = 16;
  // cycles from a window's last close at the ingress output to its result
  localparam int unsigned Tail = ZqFeLatency - ZqSampleIngressLatency;
  localparam int unsigned TailW = $clog2(Tail + 1);

  if (ZqFeLatency > MaxFeLatency) begin : g_bad_latency
    $error(
        "zq_adc_feedline: ZqFeLatency is %0d cycles, at most %0d are allowed",
        ZqFeLatency,
        MaxFeLatency
    );
  end

  if (ZqFeLatency <= ZqSampleIngressLatency + ZqMixerLatency + ZqIntegratorLatency)
  begin : g_bad_tail
    $error(
        "zq_adc_feedline: ZqFeLatency of %0d cycles leaves no time for the kernel filter",
        ZqFeLatency
    );
  end

  // SAMPLE INGRESS
  zq_adc_word_t word;
  zq_word_ctrl_t word_ctrl;
  logic window_busy;
  logic [Banks-1:0] window_bank_busy;

  zq_sample_ingress #(
      .Cfg(Cfg)
  ) u_ingress (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .adc_i              (adc_i),
      .trig_valid_i       (trig_valid_i),
      .trig_i             (trig_i),
      .trig_bank_i        (trig_bank_i),
      .trig_out_of_range_i(trig_out_of_range_i),
      .trig_swap_late_i   (trig_swap_late_i),
      .trig_ready_o       (trig_ready_o),
      .decim_i            (decim_i),
      .boxcars_i          (boxcars_i),
      .align_i            (align_i),
      .word_o             (word),
      .ctrl_o             (word_ctrl),
      .entry_valid_o      (entry_valid_o),
      .entry_o            (entry_o),
      .entry_ready_i      (entry_ready_i),
      .window_busy_o      (window_busy),
      .window_bank_busy_o (window_bank_busy)
  );

  // NCO AND MIXERS
  zq_mix_word_t  mix;
  zq_word_ctrl_t mix_ctrl_early;
  zq_word_ctrl_t mix_ctrl;

  zq_nco_mixer #(
      .Cfg(Cfg)
  ) u_mixer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_i      (word),
      .ctrl_i      (word_ctrl),
      .freq_i      (freq_i),
      .phase_i     (phase_i),
      .mix_o       (mix),
      .ctrl_early_o(mix_ctrl_early),
      .ctrl_o      (mix_ctrl)
  );

  // INTEGRATOR
  logic box_valid;
  zq_boxcar_t box;

  zq_integrator #(
      .Cfg(Cfg)
  ) u_integrator (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .mix_i       (mix),
      .ctrl_early_i(mix_ctrl_early),
      .ctrl_i      (mix_ctrl),
      .box_valid_o (box_valid),
      .box_o       (box)
  );

  // KERNEL FILTER
  zq_kernel_filter #(
      .Cfg(Cfg)
  ) u_kernel (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctrl_i      (word_ctrl),
      .box_valid_i (box_valid),
      .box_i       (box),
      .kernel_len_i(kernel_len_i),
      .out_shift_i (out_shift_i),
      .fw_req_i    (fw_req_i),
      .fw_we_i     (fw_we_i),
      .fw_bank_i   (fw_bank_i),
      .fw_tap_i    (fw_tap_i),
      .fw_tone_i   (fw_tone_i),
      .fw_wdata_i  (fw_wdata_i),
      .fw_done_o   (fw_done_o),
      .fw_rdata_o  (fw_rdata_o),
      .res_valid_o (res_valid_o),
      .res_o       (res_o)
  );

  // BUSY
  // The ingress covers a window up to its last close on ctrl_o, and a count per bank covers the
  // rest of the pipeline, through the result cycle. Windows of one bank end at least 60 cycles
  // apart, so one count per bank is enough.
  logic window_closing;
  logic [Banks-1:0] tail_busy;

  assign window_closing = word_ctrl.close && word_ctrl.last;

  for (genvar b = 0; b < Banks; b++) begin : g_tail
    logic [TailW-1:0] tail_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_q <= '0;
      end else if (window_closing && (word_ctrl.bank == 1'(b))) begin
        tail_q <= TailW'(Tail);
      end else if (tail_q != '0) begin
        tail_q <= tail_q - 1'b1;
      end
    end

    assign tail_busy[b] = tail_q != '0;
  end

  assign bank_busy_o = window_bank_busy | tail_busy;
  assign busy_o = window_busy || entry_valid_o || (tail_busy != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  fw_bank_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fw_req_i |-> !bank_busy_o[fw_bank_i])
  else $error("kernel firmware access to bank %0d while a window uses it", fw_bank_i);

  result_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_closing |-> ##(Tail) res_valid_o)
  else $error("window result did not leave %0d cycles after its last sample", ZqFeLatency);

  // Simulation only, so the cost of the deep $past is accepted.
  /* verilator lint_off TICKCOUNT */
  result_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o |-> $past(
      window_closing, Tail
  ))
  else $error("window result without a window");
  /* verilator lint_on TICKCOUNT */

  result_bank_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o |-> bank_busy_o[res_o.bank])
  else $error("window result of bank %0d while the bank is not busy", res_o.bank);

  busy_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({busy_o, bank_busy_o}))
  else $error("unknown busy");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
