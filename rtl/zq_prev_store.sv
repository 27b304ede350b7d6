// Previous check measurements for the detectors, four positions a clock.
module zq_prev_store #(
    parameter int unsigned Positions = 256,
    parameter int unsigned Lanes = 4,
    localparam int unsigned Groups = Positions / Lanes,
    localparam int unsigned GroupW = $clog2(Groups)
) (
    input logic clk_i,
    input logic rst_ni,

    // one group of positions: old values out, new values in at the same edge
    input  logic                         access_i,
    input  logic            [GroupW-1:0] group_i,
    input  logic            [ Lanes-1:0] write_i,
    input  zq_pkg::zq_llr_t [ Lanes-1:0] value_i,
    input  logic            [ Lanes-1:0] erased_i,
    output zq_pkg::zq_llr_t [ Lanes-1:0] value_o,
    output logic            [ Lanes-1:0] erased_o,

    // erase every position after this edge
    input logic erase_i
);

  import zq_pkg::*;

  // An erased position keeps a stale value; readers use the flag alone.
  zq_llr_t [Lanes-1:0] value_q[Groups];
  logic [Lanes-1:0] erased_q[Groups];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        erased_q[g] <= '1;
      end
    end else if (erase_i) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        erased_q[g] <= '1;
      end
    end else if (access_i) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (write_i[l]) begin
          erased_q[group_i][l] <= erased_i[l];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_i) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (write_i[l]) begin
          value_q[group_i][l] <= value_i[l];
        end
      end
    end
  end

  assign value_o  = value_q[group_i];
  assign erased_o = erased_q[group_i];

`ifndef SYNTHESIS
  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */
  logic [Lanes-1:0] unwritten;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      unwritten[l] = access_i && write_i[l] && !erased_o[l] && $isunknown(value_o[l]);
    end
  end

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({access_i, erase_i}))
  else $error("zq_prev_store: access or erase unknown");

  a_prev_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unwritten == '0)
  else
    $error(
        "zq_prev_store: group %0d reads lanes %b as stored but never written",
        $sampled(
            group_i
        ),
        $sampled(
            unwritten
        )
    );
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
