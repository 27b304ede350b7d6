// Capture buffer of the first 1,024 records after an arm, optionally of one channel.
module zq_stat_capture
  import zq_pkg::*;
#(
    // Unused: the capture buffer is the same in both builds.
    /* verilator lint_off UNUSEDPARAM */
    parameter zq_cfg_t Cfg = ZqCfgIq
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              rec_valid_i,
    input  zq_capture_t                       rec_i,
    input  logic                              arm_i,
    input  logic                              filter_i,
    input  logic        [     ZqChannelW-1:0] channel_i,
    output logic                              running_o,
    output logic        [ZqCaptureCountW-1:0] count_o,
    input  logic                              rd_req_i,
    input  logic        [ ZqCaptureAddrW-1:0] rd_index_i,
    output logic                              rd_done_o,
    output zq_capture_t                       rd_data_o
);

  localparam int unsigned AddrW = ZqCaptureAddrW;
  localparam int unsigned CountW = ZqCaptureCountW;
  localparam logic [CountW-1:0] LastRecord = CountW'(ZqCaptureDepth - 1);

  logic running_q;
  logic [CountW-1:0] count_q;
  logic running;
  logic [CountW-1:0] count;
  logic take;

  logic wr_valid_q;
  logic [AddrW-1:0] wr_addr_q;
  zq_capture_t wr_data_q;

  logic rd_issue;
  logic [AddrW-1:0] rd_index;

  logic ram_req;
  logic [AddrW-1:0] ram_addr;
  zq_capture_t ram_rdata;

  // STORE
  // An arm empties the buffer for the record of its own cycle.
  assign running = arm_i || running_q;
  assign count = arm_i ? '0 : count_q;
  assign take = rec_valid_i && running && (!filter_i || (rec_i.channel == channel_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q  <= 1'b0;
      count_q    <= '0;
      wr_valid_q <= 1'b0;
      wr_addr_q  <= '0;
    end else begin
      running_q  <= running && !(take && (count == LastRecord));
      count_q    <= count + CountW'(take);
      wr_valid_q <= take;
      wr_addr_q  <= count[AddrW-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      wr_data_q <= rec_i;
    end
  end

  assign running_o = running_q;
  assign count_o   = count_q;

  // FIRMWARE READ
  // Reads are allowed only while no capture runs, so at most the last store is still waiting.
  zq_stat_read #(
      .AddrW(AddrW)
  ) u_read (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rd_req_i),
      .addr_i (rd_index_i),
      .free_i (!wr_valid_q),
      .issue_o(rd_issue),
      .addr_o (rd_index),
      .done_o (rd_done_o)
  );

  assign rd_data_o = ram_rdata;

  // RAM
  assign ram_req   = wr_valid_q || rd_issue;
  assign ram_addr  = wr_valid_q ? wr_addr_q : rd_index;

  zq_ram_1p #(
      .Depth(ZqCaptureDepth),
      .Width($bits(zq_capture_t))
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (wr_valid_q),
      .addr_i (ram_addr),
      .wdata_i(wr_data_q),
      .rdata_o(ram_rdata)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= ZqCaptureDepth)
  else $error("zq_stat_capture: more than %0d records stored", ZqCaptureDepth);

  a_full_stops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count_q) == ZqCaptureDepth |-> !running_q)
  else $error("zq_stat_capture: capture still running with the buffer full");

  a_read_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_i |-> !running_q && !arm_i)
  else $error("zq_stat_capture: firmware read while a capture runs");

  a_read_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_issue |-> !wr_valid_q)
  else $error("zq_stat_capture: firmware read beside a store");

  a_store_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> running)
  else $error("zq_stat_capture: record stored with no capture running");
`endif

endmodule
