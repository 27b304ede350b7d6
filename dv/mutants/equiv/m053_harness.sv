// Parameter read stage and its m053 mutant side by side, with no firmware request for state 3.
module m053_harness
  import zq_pkg::*;
(
    input logic                                                         clk_i,
    input logic                                                         rst_ni,
    input logic                                                         active_bank_i,
    input logic                                                         rd_valid_i,
    input logic                                                         rd_bank_i,
    input logic            [ZqChannelW-1:0]                             rd_channel_i,
    input zq_state_param_t [  ZqStates-1:0]                             rd_state_i,
    input logic                                                         fw_req_i,
    input logic                                                         fw_we_i,
    input logic            [ZqChannelW-1:0]                             fw_channel_i,
    input logic            [           1:0]                             fw_state_i,
    input logic            [           1:0][ZqStates-1:0][ZqParamW-1:0] fw_data_i
);

  // STORE OUTPUTS
  // Both units see the same store, whichever build it belongs to, so its words are free inputs.
  zq_state_param_t rd_state[ZqStates];
  logic [ZqParamW-1:0] fw_data[2][ZqStates];

  for (genvar s = 0; s < ZqStates; s++) begin : g_state
    assign rd_state[s] = rd_state_i[s];
    for (genvar b = 0; b < 2; b++) begin : g_bank
      assign fw_data[b][s] = fw_data_i[b][s];
    end
  end

  // DESIGN AND MUTANT
  zq_param_set_t gold_rd_param, gate_rd_param;
  logic [ZqParamW-1:0] gold_fw_rdata, gate_fw_rdata;

  zq_param_read u_gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_bank_i(active_bank_i),
      .rd_valid_i   (rd_valid_i),
      .rd_bank_i    (rd_bank_i),
      .rd_channel_i (rd_channel_i),
      .rd_state_i   (rd_state),
      .rd_param_o   (gold_rd_param),
      .fw_req_i     (fw_req_i),
      .fw_we_i      (fw_we_i),
      .fw_channel_i (fw_channel_i),
      .fw_state_i   (fw_state_i),
      .fw_data_i    (fw_data),
      .fw_rdata_o   (gold_fw_rdata)
  );

  zq_param_read_mutant u_gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_bank_i(active_bank_i),
      .rd_valid_i   (rd_valid_i),
      .rd_bank_i    (rd_bank_i),
      .rd_channel_i (rd_channel_i),
      .rd_state_i   (rd_state),
      .rd_param_o   (gate_rd_param),
      .fw_req_i     (fw_req_i),
      .fw_we_i      (fw_we_i),
      .fw_channel_i (fw_channel_i),
      .fw_state_i   (fw_state_i),
      .fw_data_i    (fw_data),
      .fw_rdata_o   (gate_fw_rdata)
  );

  // START IN RESET
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  // FIRMWARE READ TRACKING
  // The read data register has no reset and is loaded a cycle after the read request. The copy
  // of the read flag here has the same logic as the one in the unit, so the two are merged.
  logic fw_read_q;
  logic fw_rdata_loaded_q = 1'b0;  // never cleared, as the data register keeps its value in reset

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_read_q <= 1'b0;
    end else begin
      fw_read_q <= fw_req_i && !fw_we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fw_read_q) begin
      fw_rdata_loaded_q <= 1'b1;
    end
  end

  // FIRMWARE REQUESTS
  // The register file refuses a parameter access to state 3, so it never reaches the port.
  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    if (fw_req_i) begin
      assume (fw_state_i != 2'd3);
    end
  end

  // OUTPUTS
  // The firmware read data is undefined in both units until the first read has loaded it.
  always_comb begin
    assert (gold_rd_param == gate_rd_param);
    assert (!fw_rdata_loaded_q || gold_fw_rdata == gate_fw_rdata);
  end

endmodule
