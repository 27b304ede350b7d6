// Cover points of the ADC build at its ports, feedback ports, register file and feedlines.
module tb_cover_adc
  import zq_pkg::*;
#(
    parameter int unsigned Feedlines = ZqFeedlines
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input zq_axil_req_t                 axil_i,
    input logic                         enable_i,
    input logic         [Feedlines-1:0] trig_valid_i,
    input logic         [Feedlines-1:0] trig_ready_i,
    input logic                         out_valid_i,
    input logic                         out_ready_i,
    input logic                         swap_req_i,
    input logic                         held_i
);

  localparam int unsigned HeldCycles = 4;

  tb_cover_top u_top (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axil_i       (axil_i),
      .traffic_i    ((trig_valid_i != '0) || out_valid_i),
      .output_held_i(out_valid_i && !out_ready_i && |(trig_valid_i & trig_ready_i)),
      .swap_req_i   (swap_req_i),
      .tagger_held_i(held_i)
  );

  // TRIGGER READY HELD LOW
  int unsigned stalled[Feedlines];
  logic ready_held_low;

  always @(posedge clk_i) begin
    for (int f = 0; f < Feedlines; f++) begin
      if (!rst_ni || !enable_i || !trig_valid_i[f] || trig_ready_i[f]) stalled[f] <= 0;
      else if (stalled[f] < HeldCycles) stalled[f] <= stalled[f] + 1;
    end
  end

  always_comb begin
    ready_held_low = 1'b0;
    for (int f = 0; f < Feedlines; f++) ready_held_low |= stalled[f] >= HeldCycles;
  end

  covergroup cg_adc @(posedge clk_i);
    cp_trigger_ready_held_low: coverpoint ready_held_low {bins reached = {1'b1};}
  endgroup

  cg_adc adc_cover = new();

endmodule

// FEEDBACK PORT: OVERRUN
// The other statuses are counted by the shared feedback cover points.
module tb_cover_overrun
  import zq_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input zq_feedback_t fb_i
);

  covergroup cg_overrun with function sample (zq_status_e status);
    cp_status: coverpoint status {bins overrun = {ZqStOverrun};}
  endgroup

  cg_overrun overrun_cover = new();

  always @(posedge clk_i) if (rst_ni && fb_i.valid) overrun_cover.sample(fb_i.status);

endmodule

// REGISTER FILE: SLVERR FOR AN ADC REGISTER VALUE
// The other causes are counted by the shared register file cover points.
module tb_cover_slverr_adc (
    input logic clk_i,
    input logic rst_ni,
    input logic check_i,
    input logic refused_i,
    input logic write_i,
    input logic unlisted_i,
    input logic full_strobe_i,
    input logic read_only_i,
    input logic bad_value_i,
    input logic adc_bad_value_i
);

  logic adc_value;

  assign adc_value = check_i && refused_i && !unlisted_i && !(write_i && !full_strobe_i) &&
      !(write_i && read_only_i) && !bad_value_i && adc_bad_value_i;

  covergroup cg_slverr_adc @(posedge clk_i);
    cp_adc_value: coverpoint adc_value iff (rst_ni) {bins reached = {1'b1};}
  endgroup

  cg_slverr_adc slverr_adc_cover = new();

endmodule

// FEEDLINE: WINDOW PLACEMENT, SETTINGS AND TONES
// A window's gap is the number of samples between the previous window's last sample and its
// first one, on the ingress output's word count.
module tb_cover_feedline
  import zq_pkg::*;
#(
    localparam int unsigned Banks = 2
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             trig_valid_i,
    input logic                                             trig_ready_i,
    input zq_trigger_t                                      trig_i,
    input zq_word_ctrl_t                                    ctrl_i,
    input logic          [  ZqDecimW-1:0]                   decim_i,
    input logic          [ZqBoxcarsW-1:0]                   boxcars_i,
    input logic          [     Banks-1:0][ZqKernelLenW-1:0] kernel_len_i
);

  longint word_count;
  longint last_end;
  logic last_valid;
  longint gap;
  int unsigned start_lane;
  int unsigned window_len;
  int unsigned kernel_len;
  int unsigned tones;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      word_count <= 0;
      last_valid <= 1'b0;
    end else begin
      word_count <= word_count + 1;
      if (ctrl_i.close && ctrl_i.last) begin
        last_end   <= 4 * word_count + longint'(ctrl_i.close_lane);
        last_valid <= 1'b1;
      end
    end
  end

  // The previous window may end in the word where the next one starts.
  always_comb begin
    start_lane = int'(ctrl_i.start_lane);
    if (ctrl_i.close && ctrl_i.last && ctrl_i.close_lane < ctrl_i.start_lane)
      gap = longint'(ctrl_i.start_lane) - longint'(ctrl_i.close_lane) - 1;
    else gap = 4 * word_count + longint'(ctrl_i.start_lane) - last_end - 1;
    window_len = int'(decim_i) * int'(boxcars_i);
    kernel_len = int'(kernel_len_i[ctrl_i.bank]);
    tones = $countones(trig_i.tone_mask);
  end

  covergroup cg_window with function sample (int unsigned decim, int unsigned length);
    cp_decim: coverpoint decim {bins d_4 = {4}; bins d_64 = {64};}
    cp_window: coverpoint length {bins bd_240 = {240}; bins bd_4800 = {4800};}
  endgroup

  covergroup cg_start with function sample (int unsigned lane, int unsigned samples);
    cp_lane: coverpoint lane {bins lane[] = {[0 : 3]};}
    cp_gap: coverpoint samples {bins gap[] = {[0 : 3]};}
    x_lane_gap: cross cp_lane, cp_gap;
  endgroup

  covergroup cg_kernel with function sample (int unsigned taps);
    cp_kernel: coverpoint taps {bins k_1 = {1}; bins k_256 = {256};}
  endgroup

  covergroup cg_tones with function sample (int unsigned count);
    cp_tones: coverpoint count {bins one = {1}; bins eight = {8};}
  endgroup

  cg_window window_cover = new();
  cg_start  start_cover = new();
  cg_kernel kernel_cover = new();
  cg_tones  tones_cover = new();

  // One instance per feedline, so values go to sample() (see the lane's cover points).
  always @(posedge clk_i) begin
    if (rst_ni && ctrl_i.start) begin
      window_cover.sample(int'(decim_i), window_len);
      if (last_valid && gap >= 0 && gap <= 3) start_cover.sample(start_lane, int'(gap));
    end
    if (rst_ni && ctrl_i.close && ctrl_i.last) kernel_cover.sample(kernel_len);
    if (rst_ni && trig_valid_i && trig_ready_i) tones_cover.sample(tones);
  end

endmodule

// BINDS
bind zq_adc_top tb_cover_adc u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .axil_i      (s_axil_req_i),
    .enable_i    (enable),
    .trig_valid_i(trig_valid_i),
    .trig_ready_i(trig_ready_o),
    .out_valid_i (m_axis_det_req_o.tvalid),
    .out_ready_i (m_axis_det_rsp_i.tready),
    .swap_req_i  (swap_req),
    .held_i      (u_core.tagger_held)
);

bind zq_feedback tb_cover_overrun u_cover_adc (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .fb_i  (fb_o)
);

bind zq_adc_feedline tb_cover_feedline u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .trig_valid_i(trig_valid_i),
    .trig_ready_i(trig_ready_o),
    .trig_i      (trig_i),
    .ctrl_i      (word_ctrl),
    .decim_i     (decim_i),
    .boxcars_i   (boxcars_i),
    .kernel_len_i(kernel_len_i)
);

bind zq_regfile tb_cover_slverr_adc u_cover_adc (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .check_i        (state_q == StCheck),
    .refused_i      (refused),
    .write_i        (write_q),
    .unlisted_i     (dec_q.sel == SelNone),
    .full_strobe_i  (full_strobe_q),
    .read_only_i    (dec_q.read_only),
    .bad_value_i    (dec_q.bad_value),
    .adc_bad_value_i(adc_bad_value)
);
