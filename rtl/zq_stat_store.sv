// Statistics RAM with its clear walk and firmware read port.
module zq_stat_store #(
    parameter  int unsigned Entries = 768,
    parameter  int unsigned Width   = 48,
    parameter  int unsigned WalkLag = 1,               // cycles from the clear to its first write
    localparam int unsigned AddrW   = $clog2(Entries)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    output logic             clearing_o,
    input  logic             idle_i,       // no record between its RAM read and its write
    input  logic             rec_re_i,
    input  logic [AddrW-1:0] rec_raddr_i,
    input  logic             rec_we_i,
    input  logic [AddrW-1:0] rec_waddr_i,
    input  logic [Width-1:0] rec_wdata_i,
    output logic [Width-1:0] rdata_o,
    input  logic             rd_req_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic             rd_done_o
);

  localparam int unsigned LagW = $clog2(WalkLag + 1);
  localparam logic [LagW-1:0] LagStart = LagW'(WalkLag - 1);
  localparam logic WalkAtOnce = (WalkLag == 1);

  if ((WalkLag < 1) || (WalkLag >= Entries)) begin : g_bad_lag
    $error("zq_stat_store: the walk must start after the clear and within the entries");
  end

  logic clearing_q;
  logic walking_q;
  logic [LagW-1:0] lag_q;
  logic [AddrW-1:0] walk_addr_q;

  logic rd_issue;
  logic [AddrW-1:0] rd_addr;

  logic ram_we;
  logic [AddrW-1:0] ram_waddr;
  logic [Width-1:0] ram_wdata;
  logic ram_re;
  logic [AddrW-1:0] ram_raddr;

  // CLEAR
  // The clear skips the records of exactly its own length in cycles, from its first cycle on. The
  // walk starts WalkLag cycles later, so the last reads of the records taken before the clear
  // still see the old entries, and ends as late after the skipped records. The writes of those
  // records are dropped, since the walk clears their entries anyway.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q  <= 1'b1;
      walking_q   <= WalkAtOnce;
      lag_q       <= LagStart;
      walk_addr_q <= '0;
    end else begin
      if (clear_i) begin
        clearing_q  <= 1'b1;
        walking_q   <= WalkAtOnce;
        lag_q       <= LagStart;
        walk_addr_q <= '0;
      end else if (lag_q != '0) begin
        lag_q     <= lag_q - LagW'(1);
        walking_q <= (lag_q == LagW'(1));
      end else if (walking_q) begin
        walk_addr_q <= walk_addr_q + AddrW'(1);
        if (32'(walk_addr_q) == Entries - WalkLag - 1) begin
          clearing_q <= 1'b0;
        end
        if (32'(walk_addr_q) == Entries - 1) begin
          walking_q <= 1'b0;
        end
      end
    end
  end

  assign clearing_o = clearing_q;

  // FIRMWARE READ
  zq_stat_read #(
      .AddrW(AddrW)
  ) u_read (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rd_req_i),
      .addr_i (rd_addr_i),
      .free_i (idle_i && !walking_q),
      .issue_o(rd_issue),
      .addr_o (rd_addr),
      .done_o (rd_done_o)
  );

  // RAM
  assign ram_re = rec_re_i || rd_issue;
  assign ram_raddr = rec_re_i ? rec_raddr_i : rd_addr;
  assign ram_we = (rec_we_i && !clear_i && !clearing_q && !walking_q) || walking_q;
  assign ram_waddr = walking_q ? walk_addr_q : rec_waddr_i;
  assign ram_wdata = walking_q ? '0 : rec_wdata_i;

  zq_ram_1r1w #(
      .Depth(Entries),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .wmask_i('1),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(rdata_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_walk_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walking_q && !clearing_q |-> !rec_we_i)
  else $error("zq_stat_store: clear walk and a record write in one cycle");

  a_clear_not_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !clearing_q && !walking_q)
  else $error("zq_stat_store: clear started while one runs");

  a_walk_in_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lag_q != '0 |-> clearing_q && !walking_q)
  else $error("zq_stat_store: walk started before its lag ran out");

  a_read_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_issue |-> !rec_re_i)
  else $error("zq_stat_store: firmware read beside a record read");
`endif

endmodule
