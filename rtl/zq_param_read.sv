// Read stages and access checks shared by the parameter banks in SRAM and in flops.
module zq_param_read
  import zq_pkg::*;
#(
    localparam int unsigned Banks = 2
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             active_bank_i,
    input  logic                             rd_valid_i,
    input  logic                             rd_bank_i,
    input  logic            [ZqChannelW-1:0] rd_channel_i,
    input  zq_state_param_t                  rd_state_i   [ZqStates],
    output zq_param_set_t                    rd_param_o,
    input  logic                             fw_req_i,
    input  logic                             fw_we_i,
    input  logic            [ZqChannelW-1:0] fw_channel_i,
    input  logic            [           1:0] fw_state_i,
    input  logic            [  ZqParamW-1:0] fw_data_i    [   Banks][ZqStates],
    output logic            [  ZqParamW-1:0] fw_rdata_o
);

  logic shadow_bank;

  assign shadow_bank = !active_bank_i;

  // DATAPATH READ DATA
  // The store gives the channel's entries the cycle after the read, as a RAM would.
  logic rd_data_valid_q;
  zq_param_set_t rd_param_d, rd_param_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_valid_q <= 1'b0;
    end else begin
      rd_data_valid_q <= rd_valid_i;
    end
  end

  assign rd_param_d = param_set_unpack(rd_state_i[0], rd_state_i[1], rd_state_i[2]);

  always_ff @(posedge clk_i) begin
    if (rd_data_valid_q) begin
      rd_param_q <= rd_param_d;
    end
  end

  assign rd_param_o = rd_param_q;

  // FIRMWARE READ DATA
  // The store gives every state of both banks the cycle after the request, and the port holds the
  // selected word until the next read.
  logic fw_read_q;
  logic fw_bank_q;
  logic [1:0] fw_state_q;
  logic [ZqParamW-1:0] fw_rdata_d, fw_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_read_q  <= 1'b0;
      fw_bank_q  <= 1'b0;
      fw_state_q <= '0;
    end else begin
      fw_read_q <= fw_req_i && !fw_we_i;
      if (fw_req_i && !fw_we_i) begin
        fw_bank_q  <= shadow_bank;
        fw_state_q <= fw_state_i;
      end
    end
  end

  // State 3 never reaches the port, and reads as 0 here.
  always_comb begin
    fw_rdata_d = '0;
    for (int s = 0; s < ZqStates; s++) begin
      if (fw_state_q == 2'(s)) fw_rdata_d = fw_data_i[fw_bank_q][s];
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
