// Input register for the AXI4-Stream of integrated IQ points.
module zq_iq_ingress
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgIq,
    parameter type axis_req_t = zq_axis_req_t,
    parameter type axis_rsp_t = zq_axis_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      enable_i,
    input  axis_req_t s_axis_req_i,
    output axis_rsp_t s_axis_rsp_o,
    output logic      point_valid_o,
    output zq_point_t point_o
);

  logic accept;
  logic unused_tlast;

  assign unused_tlast = s_axis_req_i.tlast;

  // tready follows the registered enable, so the port refuses points from the
  // cycle the enable write is performed and stays low through reset.
  assign s_axis_rsp_o.tready = enable_i;
  assign accept = s_axis_req_i.tvalid && enable_i;

  // POINT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_valid_o <= 1'b0;
    end else begin
      point_valid_o <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      point_o <= zq_point_t'(s_axis_req_i.tdata);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.build == ZqBuildIq)
    else $fatal(1, "zq_iq_ingress: used in a non-IQ build");
  end

  logic reset_seen;

  zq_reset_seen u_reset_seen (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seen_o(reset_seen)
  );

  a_ready_in_reset :
  assert property (@(posedge clk_i) reset_seen && !rst_ni |-> !s_axis_rsp_o.tready)
  else $error("zq_iq_ingress: tready high in reset");

  a_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) point_valid_o |-> $past(enable_i))
  else $error("zq_iq_ingress: point taken while disabled");

  a_point_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) point_valid_o |-> !$isunknown(point_o))
  else $error("zq_iq_ingress: unknown point data");
`endif

endmodule
