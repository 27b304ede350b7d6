// Cover points of the IQ build at its ports.
module tb_cover_iq
  import zq_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input zq_axil_req_t axil_i,
    input logic         point_valid_i,
    input logic         point_ready_i,
    input logic         out_valid_i,
    input logic         out_ready_i,
    input logic         swap_req_i,
    input logic         held_i
);

  tb_cover_top u_top (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axil_i       (axil_i),
      .traffic_i    (point_valid_i || out_valid_i),
      .output_held_i(out_valid_i && !out_ready_i && point_valid_i && point_ready_i),
      .swap_req_i   (swap_req_i),
      .tagger_held_i(held_i)
  );

endmodule

// BINDS
bind zq_iq_top tb_cover_iq u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .axil_i       (s_axil_req_i),
    .point_valid_i(s_axis_iq_req_i.tvalid),
    .point_ready_i(s_axis_iq_rsp_o.tready),
    .out_valid_i  (m_axis_det_req_o.tvalid),
    .out_ready_i  (m_axis_det_rsp_i.tready),
    .swap_req_i   (u_core.swap_req),
    .held_i       (u_core.tagger_held)
);
