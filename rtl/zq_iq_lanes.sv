// Classifier lane of the IQ build with its SRAM parameter bank and feedback register.
module zq_iq_lanes
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgIq,
    parameter type feedback_t = zq_feedback_t
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        active_bank_i,
    input  logic                        swap_pending_i,
    input  logic                        rec_valid_i,
    input  zq_record_t                  rec_i,
    input  logic                        fw_req_i,
    input  logic                        fw_we_i,
    input  logic       [ZqChannelW-1:0] fw_channel_i,
    input  logic       [           1:0] fw_state_i,
    input  logic       [  ZqParamW-1:0] fw_wdata_i,
    output logic       [  ZqParamW-1:0] fw_rdata_o,
    output feedback_t                   fb_o,
    output logic                        res_valid_o,
    output zq_result_t                  res_o,
    output logic       [           1:0] bank_busy_o,
    output logic                        busy_o
);

  if (Cfg.build != ZqBuildIq || Cfg.lanes != 1) begin : g_bad_cfg
    $error("zq_iq_lanes: the configuration is not the IQ build's");
  end

  logic param_rd_valid;
  logic param_rd_bank;
  logic [ZqChannelW-1:0] param_rd_channel;
  zq_param_set_t param;

  zq_param_bank #(
      .Cfg(Cfg)
  ) u_param_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_bank_i(active_bank_i),
      .rd_valid_i   (param_rd_valid),
      .rd_bank_i    (param_rd_bank),
      .rd_channel_i (param_rd_channel),
      .rd_param_o   (param),
      .fw_req_i     (fw_req_i),
      .fw_we_i      (fw_we_i),
      .fw_channel_i (fw_channel_i),
      .fw_state_i   (fw_state_i),
      .fw_wdata_i   (fw_wdata_i),
      .fw_rdata_o   (fw_rdata_o)
  );

  zq_lane #(
      .Cfg(Cfg)
  ) u_lane (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rec_valid_i       (rec_valid_i),
      .rec_i             (rec_i),
      .param_rd_valid_o  (param_rd_valid),
      .param_rd_bank_o   (param_rd_bank),
      .param_rd_channel_o(param_rd_channel),
      .param_i           (param),
      .res_valid_o       (res_valid_o),
      .res_o             (res_o),
      .bank_busy_o       (bank_busy_o),
      .busy_o            (busy_o)
  );

  zq_feedback #(
      .Cfg(Cfg)
  ) u_feedback (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .res_valid_i(res_valid_o),
      .res_i      (res_o),
      .fb_o       (fb_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The datapath reads the shadow bank, which firmware can write, only while a swap is pending.
  a_shadow_not_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      param_rd_valid |-> param_rd_bank == active_bank_i || swap_pending_i)
  else $error("zq_iq_lanes: datapath read of the shadow bank with no swap pending");
`endif

endmodule
