// Two banks of state parameters for the eight tones of one feedline, held in flops.
module zq_param_flops
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgAdc
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           active_bank_i,
    input  logic                           rd_valid_i,
    input  logic                           rd_bank_i,
    input  logic          [ZqChannelW-1:0] rd_channel_i,
    output zq_param_set_t                  rd_param_o,
    input  logic                           fw_req_i,
    input  logic                           fw_we_i,
    input  logic          [ZqChannelW-1:0] fw_channel_i,
    input  logic          [           1:0] fw_state_i,
    input  logic          [  ZqParamW-1:0] fw_wdata_i,
    output logic          [  ZqParamW-1:0] fw_rdata_o
);

  localparam int unsigned Banks = 2;

  if (Cfg.build != ZqBuildAdc) begin : g_bad_build
    $error("zq_param_flops: the flop banks belong to the ADC build only");
  end

  // The feedline bits of the channel were used to route the access here.
  logic [ZqToneW-1:0] rd_tone, fw_tone;
  logic shadow_bank;

  assign rd_tone = rd_channel_i[ZqToneW-1:0];
  assign fw_tone = fw_channel_i[ZqToneW-1:0];
  assign shadow_bank = !active_bank_i;

  // PARAMETER FLOPS
  // One register per entry, each with its own write enable, so that synthesis keeps them as flops.
  // The datapath wins a collision, as in the RAM banks of the IQ build, and an assertion of the
  // read stage catches the collision itself.
  logic [ZqParamW-1:0] entry_q[Banks][ZqTones][ZqStates];
  logic fw_write;

  assign fw_write = fw_req_i && fw_we_i && !(rd_valid_i && rd_bank_i == shadow_bank);

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar t = 0; t < ZqTones; t++) begin : g_tone
      for (genvar s = 0; s < ZqStates; s++) begin : g_state
        logic write;

        assign write = fw_write && shadow_bank == 1'(b) && fw_tone == ZqToneW'(t) &&
            fw_state_i == 2'(s);

        always_ff @(posedge clk_i) begin
          if (write) begin
            entry_q[b][t][s] <= fw_wdata_i;
          end
        end
      end
    end
  end

  // READ STAGES
  // The datapath's entry is taken in the read cycle, as a RAM would give it. Firmware has one
  // request at a time, so no write lands between its read request and the selection a cycle
  // later, and the data is again what a RAM read would give.
  zq_state_param_t rd_state_q[ZqStates];
  logic [ZqToneW-1:0] fw_tone_q;
  logic [ZqParamW-1:0] fw_data[Banks][ZqStates];

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      for (int s = 0; s < ZqStates; s++) begin
        rd_state_q[s] <= entry_q[rd_bank_i][rd_tone][s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_tone_q <= '0;
    end else if (fw_req_i && !fw_we_i) begin
      fw_tone_q <= fw_tone;
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_fw_bank
    for (genvar s = 0; s < ZqStates; s++) begin : g_fw_state
      assign fw_data[b][s] = entry_q[b][fw_tone_q][s];
    end
  end

  zq_param_read u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_bank_i(active_bank_i),
      .rd_valid_i   (rd_valid_i),
      .rd_bank_i    (rd_bank_i),
      .rd_channel_i (rd_channel_i),
      .rd_state_i   (rd_state_q),
      .rd_param_o   (rd_param_o),
      .fw_req_i     (fw_req_i),
      .fw_we_i      (fw_we_i),
      .fw_channel_i (fw_channel_i),
      .fw_state_i   (fw_state_i),
      .fw_data_i    (fw_data),
      .fw_rdata_o   (fw_rdata_o)
  );

endmodule
