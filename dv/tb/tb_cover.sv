// Cover points of the IQ build at its ports, and the binds of the shared unit cover points.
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
    input zq_feedback_t fb_i,
    input logic         swap_req_i,
    input logic         held_i
);

  // RESET AND THE FIRST CYCLE AFTER IT
  logic reset_seen;
  logic rst_q;
  logic traffic_q;
  int unsigned since_release;
  logic reset_in_traffic;
  logic first_access;

  initial reset_seen = 1'b0;

  always @(posedge clk_i) begin
    rst_q <= rst_ni;
    traffic_q <= point_valid_i || out_valid_i;
    if (!rst_ni) reset_seen <= 1'b1;
    if (!rst_ni) since_release <= 0;
    else if (since_release < 2) since_release <= since_release + 1;
  end

  assign reset_in_traffic = reset_seen && !rst_ni && rst_q && traffic_q;
  assign first_access = reset_seen && rst_ni && since_release == 0 &&
      (axil_i.ar_valid || (axil_i.aw_valid && axil_i.w_valid));

  covergroup cg_iq @(posedge clk_i);
    cp_status: coverpoint fb_i.status iff (rst_ni && fb_i.valid) {
      bins normal = {ZqStNormal};
      bins duplicate = {ZqStDuplicate};
      bins late = {ZqStLate};
      bins out_of_range = {ZqStOutOfRange};
      bins unmapped = {ZqStUnmapped};
      bins extra = {ZqStExtra};
    }
    cp_swap_mid_round: coverpoint swap_req_i && held_i iff (rst_ni) {bins reached = {1'b1};}
    cp_output_held: coverpoint out_valid_i && !out_ready_i && point_valid_i && point_ready_i
        iff (rst_ni) {
      bins reached = {1'b1};
    }
    cp_reset_in_traffic: coverpoint reset_in_traffic {bins reached = {1'b1};}
    cp_access_first_cycle: coverpoint first_access {bins reached = {1'b1};}
  endgroup

  cg_iq iq_cover = new();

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
    .fb_i         (fb_o),
    .swap_req_i   (u_core.swap_req),
    .held_i       (u_core.tagger_held)
);

bind zq_round_queue tb_cover_queue u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .drop_i   (drop),
    .crowded_i(crowded),
    .depth_i  (depth_i),
    .job_i    (job_valid_o && job_ready_i),
    .gap_i    (gap_pending_q),
    .frame_i  (take_job),
    .final_i  (head_q.final_round)
);

bind zq_lane tb_cover_lane u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .classified_i  (classified_q[LlrStart]),
    .three_states_i(chan_q[LlrStart].three_states),
    .tie_valid_i   (classified_q[LlrStart+5]),
    .tie_i         (u_llr.d_q == '0)
);

bind zq_frame_emitter tb_cover_boxplus u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(box_valid_q[0] && !box_q[0].gap),
    .check_i(box_q[0].check),
    .current_erased_i({
      box_cur_q[0][3].erased, box_cur_q[0][2].erased, box_cur_q[0][1].erased, box_cur_q[0][0].erased
    }),
    .prev_erased_i(s3_prev_erased_q)
);

bind zq_shot_tagger tb_cover_tagger u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .resync_i(resync_o)
);

bind zq_regfile tb_cover_slverr u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .check_i        (state_q == StCheck),
    .refused_i      (refused),
    .write_i        (write_q),
    .addr_i         (addr_q),
    .wdata_i        (wdata_q),
    .unlisted_i     (dec_q.sel == SelNone),
    .full_strobe_i  (full_strobe_q),
    .read_only_i    (dec_q.read_only),
    .bad_value_i    (dec_q.bad_value),
    .adc_bad_value_i(adc_bad_value),
    .static_i       (dec_q.static_reg),
    .shadow_i       (dec_q.shadow),
    .drained_i      (drained_i),
    .swap_pending_i (swap_pending_i),
    .swap_i         (dec_q.sel == SelSwap && wdata_q[SwapRequest]),
    .stats_refused_i(stats_refused),
    .map_i          (dec_q.sel == SelMap),
    .collision_i    (collision),
    .ctrl_i         (dec_q.sel == SelCtrl),
    .dense_i        (dense)
);
