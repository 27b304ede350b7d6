// Two banks of per-channel state parameters, read by the lane and written by firmware.
module zq_param_bank
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgIq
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
  localparam int unsigned Depth = Cfg.channels;
  localparam int unsigned AddrW = $clog2(Depth);

  logic shadow_bank;
  logic [Banks-1:0] rd_hit, fw_hit;
  logic [ZqParamW-1:0] ram_rdata[Banks][ZqStates];

  assign shadow_bank = !active_bank_i;

  // RAM PORTS
  // The datapath wins a collision so that its fixed latency holds; the assertion below catches
  // the collision itself.
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    assign rd_hit[b] = rd_valid_i && (rd_bank_i == 1'(b));
    assign fw_hit[b] = fw_req_i && (shadow_bank == 1'(b));

    for (genvar s = 0; s < ZqStates; s++) begin : g_state
      logic fw_access;
      logic req, we;
      logic [AddrW-1:0] addr;

      assign fw_access = fw_hit[b] && (fw_state_i == 2'(s)) && !rd_hit[b];
      assign req = rd_hit[b] || fw_access;
      assign we = fw_access && fw_we_i;
      assign addr = rd_hit[b] ? AddrW'(rd_channel_i) : AddrW'(fw_channel_i);

      zq_ram_1p #(
          .Depth(Depth),
          .Width(ZqParamW)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .req_i  (req),
          .we_i   (we),
          .addr_i (addr),
          .wdata_i(fw_wdata_i),
          .rdata_o(ram_rdata[b][s])
      );
    end
  end

  // DATAPATH READ DATA
  logic rd_bank_q;
  zq_state_param_t state[ZqStates];
  zq_param_set_t rd_param_d, rd_param_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
    end else if (rd_valid_i) begin
      rd_bank_q <= rd_bank_i;
    end
  end

  for (genvar s = 0; s < ZqStates; s++) begin : g_unpack
    assign state[s] = ram_rdata[rd_bank_q][s];
  end

  assign rd_param_d = param_set_unpack(state[0], state[1], state[2]);

  logic rd_data_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_valid_q <= 1'b0;
    end else begin
      rd_data_valid_q <= rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_data_valid_q) begin
      rd_param_q <= rd_param_d;
    end
  end

  assign rd_param_o = rd_param_q;

  // FIRMWARE READ DATA
  logic fw_read_q;
  logic fw_bank_q;
  logic [1:0] fw_state_q;
  logic [ZqParamW-1:0] fw_rdata_q;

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
  logic [ZqParamW-1:0] fw_rdata_d;

  always_comb begin
    fw_rdata_d = '0;
    for (int s = 0; s < ZqStates; s++) begin
      if (fw_state_q == 2'(s)) fw_rdata_d = ram_rdata[fw_bank_q][s];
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
