// One feedline front end with only its first tones brought out, for layout.
module zq_adc_feedline_reduced
  import zq_pkg::*;
#(
    parameter  int unsigned Tones = 1,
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
    output logic res_bank_o,
    output zq_iq_t [Tones-1:0] res_tone_o,
    input logic [ZqDecimW-1:0] decim_i,
    input logic [ZqBoxcarsW-1:0] boxcars_i,
    input logic [ZqAlignW-1:0] align_i,
    input logic [Tones-1:0][ZqPhaseW-1:0] freq_i,
    input logic [Tones-1:0][ZqPhaseW-1:0] phase_i,
    input logic [Banks-1:0][ZqKernelLenW-1:0] kernel_len_i,
    input logic [Banks-1:0][Tones-1:0][ZqOutShiftW-1:0] out_shift_i,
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

  if (Tones < 1 || Tones > ZqTones) begin : g_bad_tones
    $error("zq_adc_feedline_reduced: Tones is %0d, 1 to %0d are allowed", Tones, ZqTones);
  end

  // TONE SETTINGS
  // Tones past the first ones get zero settings and their results are left
  // open, so synthesis removes their mixers, sums and kernel products. The
  // kernel tap SRAMs stay whole, as the firmware port reads every tone.
  logic [ZqTones-1:0][ZqPhaseW-1:0] freq;
  logic [ZqTones-1:0][ZqPhaseW-1:0] phase;
  logic [Banks-1:0][ZqTones-1:0][ZqOutShiftW-1:0] out_shift;
  zq_window_result_t res;

  always_comb begin
    freq = '0;
    phase = '0;
    out_shift = '0;
    for (int t = 0; t < Tones; t++) begin
      freq[t]  = freq_i[t];
      phase[t] = phase_i[t];
      for (int b = 0; b < Banks; b++) begin
        out_shift[b][t] = out_shift_i[b][t];
      end
    end
  end

  zq_adc_feedline #(
      .Cfg(ZqCfgAdc)
  ) u_feedline (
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
      .entry_valid_o      (entry_valid_o),
      .entry_o            (entry_o),
      .entry_ready_i      (entry_ready_i),
      .res_valid_o        (res_valid_o),
      .res_o              (res),
      .decim_i            (decim_i),
      .boxcars_i          (boxcars_i),
      .align_i            (align_i),
      .freq_i             (freq),
      .phase_i            (phase),
      .kernel_len_i       (kernel_len_i),
      .out_shift_i        (out_shift),
      .fw_req_i           (fw_req_i),
      .fw_we_i            (fw_we_i),
      .fw_bank_i          (fw_bank_i),
      .fw_tap_i           (fw_tap_i),
      .fw_tone_i          (fw_tone_i),
      .fw_wdata_i         (fw_wdata_i),
      .fw_done_o          (fw_done_o),
      .fw_rdata_o         (fw_rdata_o),
      .busy_o             (busy_o),
      .bank_busy_o        (bank_busy_o)
  );

  assign res_bank_o = res.bank;
  assign res_tone_o = res.tone[Tones-1:0];

endmodule
