// Firmware read port of a statistics RAM, with one read outstanding.
module zq_stat_read #(
    parameter int unsigned AddrW = 10
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic             free_i,   // no other access to the RAM this cycle
    output logic             issue_o,
    output logic [AddrW-1:0] addr_o,
    output logic             done_o    // read data on the RAM output
);

  logic pending_q;
  logic [AddrW-1:0] addr_q;
  logic issue_q;

  assign issue_o = pending_q && free_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      addr_q    <= '0;
      issue_q   <= 1'b0;
    end else begin
      if (req_i) begin
        pending_q <= 1'b1;
        addr_q    <= addr_i;
      end else if (issue_o) begin
        pending_q <= 1'b0;
      end
      issue_q <= issue_o;
    end
  end

  assign addr_o = addr_q;
  assign done_o = issue_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !pending_q)
  else $error("zq_stat_read: second firmware read while one is outstanding");

  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !issue_o)
  else $error("zq_stat_read: read issued twice");
`endif

endmodule
