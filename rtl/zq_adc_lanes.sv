// Four classifier lanes of the ADC build with their record joins, parameter flops, feedback and merge.
module zq_adc_lanes
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgAdc,
    parameter type feedback_t = zq_feedback_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                active_bank_i,
    input  logic                                rec_valid_i,
    input  zq_record_t                          rec_i,
    input  logic              [ZqFeedlines-1:0] desc_valid_i,
    input  zq_window_desc_t   [ZqFeedlines-1:0] desc_i,
    input  logic              [ZqFeedlines-1:0] res_valid_i,
    input  zq_window_result_t [ZqFeedlines-1:0] res_i,
    input  logic                                fw_req_i,
    input  logic                                fw_we_i,
    input  logic              [ ZqChannelW-1:0] fw_channel_i,
    input  logic              [            1:0] fw_state_i,
    input  logic              [   ZqParamW-1:0] fw_wdata_i,
    output logic              [   ZqParamW-1:0] fw_rdata_o,
    output feedback_t         [ZqFeedlines-1:0] fb_o,
    output logic                                res_valid_o,
    output zq_result_t                          res_o,
    output logic              [ZqFeedlines-1:0] enter_valid_o,
    output logic              [ZqFeedlines-1:0] enter_bank_o,
    output logic              [ZqFeedlines-1:0] enter_overrun_o,
    output logic                                busy_o
);

  localparam int unsigned Lanes = ZqFeedlines;
  localparam int unsigned LaneW = $clog2(Lanes);

  if (Cfg.lanes != Lanes || Cfg.channels != Lanes * ZqTones) begin : g_bad_cfg
    $error(
        "zq_adc_lanes: %0d lanes of %0d channels configured, the unit has %0d of %0d",
        Cfg.lanes,
        Cfg.channels,
        Lanes,
        Lanes * ZqTones
    );
  end

  // CHANNEL ROUTING
  // Channel 8f + t is tone t of feedline f.
  logic [LaneW-1:0] rec_lane, fw_lane;

  assign rec_lane = rec_i.channel[ZqToneW+:LaneW];
  assign fw_lane  = fw_channel_i[ZqToneW+:LaneW];

  // FIRMWARE READ DATA
  // The lane of a read is delayed with the read, so the port holds its data until the next read.
  logic fw_read_q;
  logic [LaneW-1:0] fw_lane_q1, fw_lane_q2;
  logic [ZqParamW-1:0] fw_rdata[Lanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_read_q  <= 1'b0;
      fw_lane_q1 <= '0;
      fw_lane_q2 <= '0;
    end else begin
      fw_read_q <= fw_req_i && !fw_we_i;
      if (fw_req_i && !fw_we_i) fw_lane_q1 <= fw_lane;
      if (fw_read_q) fw_lane_q2 <= fw_lane_q1;
    end
  end

  assign fw_rdata_o = fw_rdata[fw_lane_q2];

  // LANES
  logic [Lanes-1:0] join_busy, lane_busy, fb_valid, lane_res_valid, merge_pop;
  zq_result_t [Lanes-1:0] lane_res;

  for (genvar f = 0; f < Lanes; f++) begin : g_lane
    logic join_valid;
    zq_record_t join_rec;
    logic param_rd_valid, param_rd_bank;
    logic [ZqChannelW-1:0] param_rd_channel;
    zq_param_set_t param;
    // The flops answer every read at once, so the lane's bank use is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [1:0] bank_busy;
    /* verilator lint_on UNUSEDSIGNAL */
    zq_feedback_t fb;

    zq_record_join #(
        .Cfg(Cfg)
    ) u_join (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .rec_valid_i (rec_valid_i && rec_lane == LaneW'(f)),
        .rec_i       (rec_i),
        .desc_valid_i(desc_valid_i[f]),
        .desc_i      (desc_i[f]),
        .res_valid_i (res_valid_i[f]),
        .res_i       (res_i[f]),
        .merge_pop_i (merge_pop[f]),
        .lane_valid_o(join_valid),
        .lane_rec_o  (join_rec),
        .busy_o      (join_busy[f])
    );

    // Swap-late records were never counted in flight.
    assign enter_valid_o[f] = join_valid && !join_rec.swap_late;
    assign enter_bank_o[f] = join_valid && join_rec.bank;
    assign enter_overrun_o[f] = join_valid && join_rec.overrun;

    zq_param_flops #(
        .Cfg(Cfg)
    ) u_param (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .active_bank_i(active_bank_i),
        .rd_valid_i   (param_rd_valid),
        .rd_bank_i    (param_rd_bank),
        .rd_channel_i (param_rd_channel),
        .rd_param_o   (param),
        .fw_req_i     (fw_req_i && fw_lane == LaneW'(f)),
        .fw_we_i      (fw_we_i),
        .fw_channel_i (fw_channel_i),
        .fw_state_i   (fw_state_i),
        .fw_wdata_i   (fw_wdata_i),
        .fw_rdata_o   (fw_rdata[f])
    );

    zq_lane #(
        .Cfg(Cfg)
    ) u_lane (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .rec_valid_i       (join_valid),
        .rec_i             (join_rec),
        .param_rd_valid_o  (param_rd_valid),
        .param_rd_bank_o   (param_rd_bank),
        .param_rd_channel_o(param_rd_channel),
        .param_i           (param),
        .res_valid_o       (lane_res_valid[f]),
        .res_o             (lane_res[f]),
        .bank_busy_o       (bank_busy),
        .busy_o            (lane_busy[f])
    );

    zq_feedback #(
        .Cfg(Cfg)
    ) u_feedback (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .res_valid_i(lane_res_valid[f]),
        .res_i      (lane_res[f]),
        .fb_o       (fb)
    );

    assign fb_o[f] = fb;
    assign fb_valid[f] = fb.valid;
  end

  // MERGE
  logic merge_busy;

  zq_lane_merge #(
      .Cfg(Cfg)
  ) u_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lane_res_valid),
      .in_i       (lane_res),
      .res_valid_o(res_valid_o),
      .res_o      (res_o),
      .pop_o      (merge_pop),
      .busy_o     (merge_busy)
  );

  assign busy_o = (join_busy != '0) || (lane_busy != '0) || (fb_valid != '0) || merge_busy;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  rec_channel_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_i |-> rec_i.channel < ZqChannelW'(Lanes * ZqTones))
  else $error("record of channel %0d", rec_i.channel);

  fw_channel_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fw_req_i |-> fw_channel_i < ZqChannelW'(Lanes * ZqTones))
  else $error("firmware access to channel %0d", fw_channel_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
