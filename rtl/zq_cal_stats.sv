// Calibration statistics of the classified record stream: moments, histogram and capture.
module zq_cal_stats
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgIq
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             res_valid_i,
    input  zq_result_t       res_i,
    input  zq_stats_ctrl_t   ctrl_i,
    output zq_stats_status_t status_o,
    input  zq_stat_rd_req_t  rd_req_i,
    output zq_stat_rd_rsp_t  rd_rsp_o,
    output zq_counter_inc_t  counter_inc_o
);

  localparam int unsigned EntryAw = $clog2(Cfg.channels * ZqStates);
  localparam int unsigned HistLead = 2;  // cycles from a histogram result to its moments result

  logic labelled;
  zq_capture_t capture_rec;

  logic moment_skipped;
  logic moment_overflow;
  logic hist_overflow;
  logic [HistLead-1:0] hist_overflow_q;  // delay line, oldest in the top bit
  logic moment_rd_done;
  logic hist_rd_done;
  logic capture_rd_done;

  // LABELLED RECORDS
  // The erasure bit is set exactly for the records that were not classified.
  assign labelled = res_valid_i && !res_i.erasure && (res_i.rec.prepared != ZqStateAny);

  // MOMENTS
  zq_stat_moments #(
      .Cfg(Cfg)
  ) u_moments (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_valid_i(labelled),
      .channel_i  (res_i.rec.channel),
      .state_i    (res_i.rec.prepared),
      .i_i        (res_i.rec.i),
      .q_i        (res_i.rec.q),
      .freeze_i   (ctrl_i.freeze),
      .clear_i    (ctrl_i.clear_moments),
      .skipped_o  (moment_skipped),
      .overflow_o (moment_overflow),
      .clearing_o (status_o.clearing_moments),
      .rd_req_i   (rd_req_i.req && (rd_req_i.target == ZqStatRdMoment)),
      .rd_entry_i (rd_req_i.addr[EntryAw-1:0]),
      .rd_done_o  (moment_rd_done),
      .rd_data_o  (rd_rsp_o.moment)
  );

  // HISTOGRAM
  zq_stat_hist #(
      .Cfg(Cfg)
  ) u_hist (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rec_valid_i     (labelled),
      .channel_i       (res_i.rec.channel),
      .state_i         (res_i.rec.prepared),
      .i_i             (res_i.rec.i),
      .q_i             (res_i.rec.q),
      .freeze_i        (ctrl_i.freeze),
      .clear_i         (ctrl_i.clear_hist),
      .select_channel_i(ctrl_i.hist_channel),
      .select_state_i  (ctrl_i.hist_state),
      .offset_i_i      (ctrl_i.offset_i),
      .offset_q_i      (ctrl_i.offset_q),
      .shift_i_i       (ctrl_i.shift_i),
      .shift_q_i       (ctrl_i.shift_q),
      .overflow_o      (hist_overflow),
      .clearing_o      (status_o.clearing_hist),
      .rd_req_i        (rd_req_i.req && (rd_req_i.target == ZqStatRdHist)),
      .rd_bin_i        (rd_req_i.addr),
      .rd_done_o       (hist_rd_done),
      .rd_data_o       (rd_rsp_o.bin)
  );

  // CAPTURE
  always_comb begin
    capture_rec           = '0;
    capture_rec.i         = res_i.rec.i;
    capture_rec.q         = res_i.rec.q;
    capture_rec.channel   = res_i.rec.channel;
    capture_rec.round     = res_i.rec.round;
    capture_rec.prepared  = res_i.rec.prepared;
    capture_rec.status    = res_i.rec.status;
    capture_rec.hard      = res_i.hard;
    capture_rec.leak      = res_i.leak;
    capture_rec.erasure   = res_i.erasure;
    capture_rec.llr       = res_i.llr;
    capture_rec.bank      = res_i.rec.bank;
    capture_rec.timestamp = res_i.rec.timestamp[31:0];
  end

  zq_stat_capture #(
      .Cfg(Cfg)
  ) u_capture (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_valid_i(res_valid_i),
      .rec_i      (capture_rec),
      .arm_i      (ctrl_i.capture_arm),
      .filter_i   (ctrl_i.capture_filter),
      .channel_i  (ctrl_i.capture_channel),
      .running_o  (status_o.capture_running),
      .count_o    (status_o.capture_count),
      .rd_req_i   (rd_req_i.req && (rd_req_i.target == ZqStatRdCapture)),
      .rd_index_i (rd_req_i.addr[ZqCaptureAddrW-1:0]),
      .rd_done_o  (capture_rd_done),
      .rd_data_o  (rd_rsp_o.capture)
  );

  assign rd_rsp_o.done = moment_rd_done || hist_rd_done || capture_rd_done;

  // COUNTERS
  // The histogram result is two stages ahead of the moments, so its flag is delayed to meet the
  // same record and a record that saturates both counts once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_overflow_q <= '0;
    end else begin
      hist_overflow_q <= {hist_overflow_q[HistLead-2:0], hist_overflow};
    end
  end

  always_comb begin
    counter_inc_o = '0;
    counter_inc_o[ZqCntStatOverflow] = zq_inc_t'(moment_overflow || hist_overflow_q[HistLead-1]);
    counter_inc_o[ZqCntStatSkipped] = zq_inc_t'(moment_skipped);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_read_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {moment_rd_done, hist_rd_done, capture_rd_done}
  ))
  else $error("zq_cal_stats: two firmware reads answered in one cycle");

  a_one_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_i.clear_moments || ctrl_i.clear_hist || ctrl_i.capture_arm |=>
      !ctrl_i.clear_moments && !ctrl_i.clear_hist && !ctrl_i.capture_arm)
  else $error("zq_cal_stats: clear or arm longer than one cycle");
`endif

endmodule
