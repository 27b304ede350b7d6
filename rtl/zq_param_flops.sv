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
  // The datapath wins a collision, as in the RAM banks of the IQ build; the assertion below
  // catches the collision itself.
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

  // DATAPATH READ
  // The entry is taken in the read cycle, as a RAM would give it, and unpacked a cycle later.
  logic rd_data_valid_q;
  zq_state_param_t rd_state_q[ZqStates];
  zq_param_set_t rd_param_d, rd_param_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_valid_q <= 1'b0;
    end else begin
      rd_data_valid_q <= rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      for (int s = 0; s < ZqStates; s++) begin
        rd_state_q[s] <= entry_q[rd_bank_i][rd_tone][s];
      end
    end
  end

  assign rd_param_d = param_set_unpack(rd_state_q[0], rd_state_q[1], rd_state_q[2]);

  always_ff @(posedge clk_i) begin
    if (rd_data_valid_q) begin
      rd_param_q <= rd_param_d;
    end
  end

  assign rd_param_o = rd_param_q;

  // FIRMWARE READ
  // Firmware has one request at a time, so no write lands between the read request and the
  // selection a cycle later, and the data is what a RAM read would give.
  logic fw_read_q;
  logic fw_bank_q;
  logic [ZqToneW-1:0] fw_tone_q;
  logic [1:0] fw_state_q;
  logic [ZqParamW-1:0] fw_rdata_d, fw_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_read_q  <= 1'b0;
      fw_bank_q  <= 1'b0;
      fw_tone_q  <= '0;
      fw_state_q <= '0;
    end else begin
      fw_read_q <= fw_req_i && !fw_we_i;
      if (fw_req_i && !fw_we_i) begin
        fw_bank_q  <= shadow_bank;
        fw_tone_q  <= fw_tone;
        fw_state_q <= fw_state_i;
      end
    end
  end

  // State 3 never reaches the port, and reads as 0 here.
  always_comb begin
    fw_rdata_d = '0;
    for (int s = 0; s < ZqStates; s++) begin
      if (fw_state_q == 2'(s)) fw_rdata_d = entry_q[fw_bank_q][fw_tone_q][s];
    end
  end

  always_ff @(posedge clk_i) begin
    if (fw_read_q) begin
      fw_rdata_q <= fw_rdata_d;
    end
  end

  assign fw_rdata_o = fw_rdata_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  fw_not_on_read_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fw_req_i && rd_valid_i |-> rd_bank_i != shadow_bank)
  else $error("firmware access to bank %0d while the datapath reads it", shadow_bank);

  fw_state_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fw_req_i |-> fw_state_i < 2'(ZqStates))
  else $error("firmware access to state %0d", fw_state_i);

  rd_valid_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({rd_valid_i, fw_req_i}))
  else $error("unknown read or firmware request");

  rd_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> !$isunknown(
      {rd_bank_i, rd_channel_i, active_bank_i}
  ))
  else $error("unknown datapath read request");

  fw_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fw_req_i |-> !$isunknown(
      {fw_we_i, fw_channel_i, fw_state_i, active_bank_i}
  ))
  else $error("unknown firmware request");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
