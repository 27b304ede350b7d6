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
  // The datapath wins a collision so that its fixed latency holds. An assertion of the read stage
  // catches the collision itself.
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

  // READ STAGES
  logic rd_bank_q;
  zq_state_param_t rd_state[ZqStates];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
    end else if (rd_valid_i) begin
      rd_bank_q <= rd_bank_i;
    end
  end

  for (genvar s = 0; s < ZqStates; s++) begin : g_state_data
    assign rd_state[s] = ram_rdata[rd_bank_q][s];
  end

  zq_param_read u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_bank_i(active_bank_i),
      .rd_valid_i   (rd_valid_i),
      .rd_bank_i    (rd_bank_i),
      .rd_channel_i (rd_channel_i),
      .rd_state_i   (rd_state),
      .rd_param_o   (rd_param_o),
      .fw_req_i     (fw_req_i),
      .fw_we_i      (fw_we_i),
      .fw_channel_i (fw_channel_i),
      .fw_state_i   (fw_state_i),
      .fw_data_i    (ram_rdata),
      .fw_rdata_o   (fw_rdata_o)
  );

endmodule
