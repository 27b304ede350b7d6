// Merge of the four lanes' results into one stream, round robin over one FIFO per lane.
module zq_lane_merge
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgAdc
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic       [ZqFeedlines-1:0] in_valid_i,
    input  zq_result_t [ZqFeedlines-1:0] in_i,
    output logic                         res_valid_o,
    output zq_result_t                   res_o,
    output logic       [ZqFeedlines-1:0] pop_o,
    output logic                         busy_o
);

  localparam int unsigned Lanes = ZqFeedlines;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned CntW = $clog2(ZqMergeDepth + 1);

  if (Cfg.lanes != Lanes) begin : g_bad_lanes
    $error("zq_lane_merge: %0d lanes configured, the merge takes %0d", Cfg.lanes, Lanes);
  end

  // LANE FIFOS
  logic [Lanes-1:0] fifo_ready, fifo_valid, fifo_pop;
  zq_result_t [Lanes-1:0] fifo_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CntW-1:0] fifo_count[Lanes];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar f = 0; f < Lanes; f++) begin : g_fifo
    zq_fifo #(
        .T    (zq_result_t),
        .Depth(ZqMergeDepth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (in_valid_i[f]),
        .in_ready_o (fifo_ready[f]),
        .in_data_i  (in_i[f]),
        .out_valid_o(fifo_valid[f]),
        .out_ready_i(fifo_pop[f]),
        .out_data_o (fifo_head[f]),
        .count_o    (fifo_count[f])
    );
  end

  // ROUND-ROBIN GRANT
  // The first non-empty FIFO after the one granted last; lane 0 comes first after reset.
  logic [LaneW-1:0] last_q, grant;
  logic grant_valid;

  always_comb begin
    grant = last_q;
    grant_valid = 1'b0;
    for (int step = Lanes; step >= 1; step--) begin
      if (fifo_valid[LaneW'(last_q+LaneW'(step))]) begin
        grant = LaneW'(last_q + LaneW'(step));
        grant_valid = 1'b1;
      end
    end
  end

  always_comb begin
    fifo_pop = '0;
    fifo_pop[grant] = grant_valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= LaneW'(Lanes - 1);
    end else if (grant_valid) begin
      last_q <= grant;
    end
  end

  // OUTPUT REGISTER
  logic res_valid_q;
  zq_result_t res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= grant_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_valid) begin
      res_q <= fifo_head[grant];
    end
  end

  assign res_valid_o = res_valid_q;
  assign res_o = res_q;
  assign pop_o = fifo_pop;
  assign busy_o = (in_valid_i != '0) || (fifo_valid != '0) || res_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar f = 0; f < Lanes; f++) begin : g_checks
    overflow_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i[f] |-> fifo_ready[f])
    else $error("merge FIFO of lane %0d overflows", f);
  end

  grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fifo_valid != '0) |-> grant_valid)
  else $error("a record waits while the merge output is idle");

  in_valid_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i))
  else $error("unknown lane result valid");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
