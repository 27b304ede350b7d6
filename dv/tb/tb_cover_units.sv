// Cover points that both builds share, and their binds into the shared units.

// TOP PORTS: SWAP, HELD OUTPUT, RESET AND FIRST ACCESS
// Each build's own cover module derives the traffic and held-output terms from its ports.
module tb_cover_top
  import zq_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input zq_axil_req_t axil_i,
    input logic         traffic_i,      // a point, trigger or frame beat offered
    input logic         output_held_i,  // output held while an input is taken
    input logic         swap_req_i,
    input logic         tagger_held_i
);

  logic reset_seen;
  logic rst_q;
  logic traffic_q;
  int unsigned since_release;
  logic reset_in_traffic;
  logic first_access;

  initial reset_seen = 1'b0;

  always @(posedge clk_i) begin
    rst_q <= rst_ni;
    traffic_q <= traffic_i;
    if (!rst_ni) reset_seen <= 1'b1;
    if (!rst_ni) since_release <= 0;
    else if (since_release < 2) since_release <= since_release + 1;
  end

  assign reset_in_traffic = reset_seen && !rst_ni && rst_q && traffic_q;
  assign first_access = reset_seen && rst_ni && since_release == 0 &&
      (axil_i.ar_valid || (axil_i.aw_valid && axil_i.w_valid));

  covergroup cg_top @(posedge clk_i);
    cp_swap_mid_round: coverpoint swap_req_i && tagger_held_i iff (rst_ni) {bins reached = {1'b1};}
    cp_output_held: coverpoint output_held_i iff (rst_ni) {bins reached = {1'b1};}
    cp_reset_in_traffic: coverpoint reset_in_traffic {bins reached = {1'b1};}
    cp_access_first_cycle: coverpoint first_access {bins reached = {1'b1};}
  endgroup

  cg_top top_cover = new();

endmodule

// FEEDBACK PORT: RECORD STATUS
// One instance per feedback port, so the status goes to sample() (see the lane's cover points).
// OVERRUN is a point of the ADC build only.
module tb_cover_status
  import zq_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input zq_feedback_t fb_i
);

  covergroup cg_status with function sample (zq_status_e status);
    cp_status: coverpoint status {
      bins normal = {ZqStNormal};
      bins duplicate = {ZqStDuplicate};
      bins late = {ZqStLate};
      bins out_of_range = {ZqStOutOfRange};
      bins unmapped = {ZqStUnmapped};
      bins extra = {ZqStExtra};
    }
  endgroup

  cg_status status_cover = new();

  always @(posedge clk_i) if (rst_ni && fb_i.valid) status_cover.sample(fb_i.status);

endmodule

// ROUND QUEUE: DROPS AND FRAME KINDS
module tb_cover_queue
  import zq_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                drop_i,
    input logic                crowded_i,
    input logic [ZqDepthW-1:0] depth_i,
    input logic                job_i,      // job taken by the emitter
    input logic                gap_i,      // the job carries a gap range
    input logic                frame_i,    // the job carries a round's frame
    input logic                final_i
);

  typedef enum int {
    EventNone,
    EventDepthDrop1,
    EventDepthDrop16,
    EventDepthDropOther,
    EventFullDrop
  } drop_e;

  drop_e drop_event;

  always_comb begin
    drop_event = EventNone;
    if (drop_i && crowded_i) drop_event = EventFullDrop;
    else if (drop_i && depth_i == 5'd1) drop_event = EventDepthDrop1;
    else if (drop_i && depth_i == 5'd16) drop_event = EventDepthDrop16;
    else if (drop_i) drop_event = EventDepthDropOther;
  end

  covergroup cg_queue @(posedge clk_i);
    cp_drop: coverpoint drop_event iff (rst_ni) {
      bins depth_1 = {EventDepthDrop1};
      bins depth_16 = {EventDepthDrop16};
      bins queue_full = {EventFullDrop};
    }
    cp_gap_frame: coverpoint job_i && gap_i iff (rst_ni) {bins emitted = {1'b1};}
    cp_final_frame: coverpoint job_i && frame_i && final_i iff (rst_ni) {bins emitted = {1'b1};}
  endgroup

  cg_queue queue_cover = new();

endmodule

// LANE: STATE COUNT AND LIKELIHOOD TIES
// In the coverage models every instance of a bound covergroup reads the signals of one
// instance, so a unit with several instances passes its values to sample() instead.
module tb_cover_lane (
    input logic clk_i,
    input logic rst_ni,
    input logic classified_i,  // record at the LLR unit's input
    input logic three_states_i,
    input logic tie_valid_i,  // record at the LLR unit's clamp stage
    input logic tie_i  // bit likelihoods equal there
);

  covergroup cg_lane_states with function sample (bit three_states);
    cp_states: coverpoint three_states {bins two = {1'b0}; bins three = {1'b1};}
  endgroup

  covergroup cg_lane_tie with function sample (bit tie);
    cp_tie: coverpoint tie {bins exact = {1'b1};}
  endgroup

  cg_lane_states states_cover = new();
  cg_lane_tie tie_cover = new();

  always @(posedge clk_i) begin
    if (rst_ni && classified_i) states_cover.sample(three_states_i);
    if (rst_ni && tie_valid_i) tie_cover.sample(tie_i);
  end

endmodule

// FRAME EMITTER: BOXPLUS WITH AN ERASURE
module tb_cover_boxplus #(
    parameter int unsigned Lanes = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic [Lanes-1:0] check_i,
    input logic [Lanes-1:0] current_erased_i,
    input logic [Lanes-1:0] prev_erased_i
);

  logic current_only;
  logic prev_only;

  assign current_only = valid_i && |(check_i & current_erased_i & ~prev_erased_i);
  assign prev_only = valid_i && |(check_i & prev_erased_i & ~current_erased_i);

  covergroup cg_boxplus @(posedge clk_i);
    cp_current_erased: coverpoint current_only iff (rst_ni) {bins reached = {1'b1};}
    cp_prev_erased: coverpoint prev_only iff (rst_ni) {bins reached = {1'b1};}
  endgroup

  cg_boxplus boxplus_cover = new();

endmodule

// TAGGER: RESYNCHRONISATION
module tb_cover_tagger (
    input logic clk_i,
    input logic rst_ni,
    input logic resync_i
);

  covergroup cg_tagger @(posedge clk_i);
    cp_resync: coverpoint resync_i iff (rst_ni) {bins reached = {1'b1};}
  endgroup

  cg_tagger tagger_cover = new();

endmodule

// REGISTER FILE: EVERY CAUSE OF SLVERR
// The cause is the first of the specification's checks that refuses the access.
module tb_cover_slverr
  import zq_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   check_i,          // access in its check cycle
    input logic                   refused_i,
    input logic                   write_i,
    input logic [ZqAxilAddrW-1:0] addr_i,
    input logic [ZqAxilDataW-1:0] wdata_i,
    input logic                   unlisted_i,
    input logic                   full_strobe_i,
    input logic                   read_only_i,
    input logic                   bad_value_i,
    input logic                   adc_bad_value_i,
    input logic                   static_i,
    input logic                   shadow_i,
    input logic                   drained_i,
    input logic                   swap_pending_i,
    input logic                   swap_i,
    input logic                   stats_refused_i,
    input logic                   map_i,
    input logic                   collision_i,
    input logic                   ctrl_i,
    input logic                   dense_i
);

  localparam logic [ZqAxilAddrW-1:0] WindowMask = 16'hC000;
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlRestart = 1;

  typedef enum int {
    CauseNone,
    CauseReadUnlisted,
    CauseWriteUnlisted,
    CauseStrobe,
    CauseReadOnly,
    CauseTimeoutZero,
    CauseDepthRange,
    CauseParamState,
    CauseMomentSelectValue,
    CauseAdcValue,
    CauseOtherValue,
    CauseStaticBusy,
    CauseShadowPending,
    CauseSwapPending,
    CauseStatsClearRunning,
    CauseHistSettingUnfrozen,
    CauseMomentSelectUnfrozen,
    CauseHistReadUnfrozen,
    CauseCaptureReadRunning,
    CauseOtherStats,
    CauseMapCollision,
    CauseEnableNotDense,
    CauseRestartBusy,
    CauseUnknown
  } cause_e;

  cause_e cause;

  always_comb begin
    cause = CauseNone;
    if (check_i && refused_i) begin
      if (unlisted_i) cause = write_i ? CauseWriteUnlisted : CauseReadUnlisted;
      else if (write_i && !full_strobe_i) cause = CauseStrobe;
      else if (write_i && read_only_i) cause = CauseReadOnly;
      // A TIMEOUT of 0 also fails the ADC build's TIMEOUT rule. It is decoded as a TIMEOUT of 0,
      // because that check comes before the ADC range rules.
      else if (bad_value_i) begin
        if (addr_i == ZqRegTimeout) cause = CauseTimeoutZero;
        else if (addr_i == ZqRegDepth) cause = CauseDepthRange;
        else if (addr_i == ZqRegMomentSelect) cause = CauseMomentSelectValue;
        else if ((addr_i & WindowMask) == ZqRegParamBase) cause = CauseParamState;
        else cause = CauseOtherValue;
      end else if (adc_bad_value_i) cause = CauseAdcValue;
      else if (write_i && static_i && !drained_i) cause = CauseStaticBusy;
      else if (shadow_i && swap_pending_i) cause = CauseShadowPending;
      else if (write_i && swap_i && swap_pending_i) cause = CauseSwapPending;
      else if (stats_refused_i) begin
        if (addr_i == ZqRegStatsCtrl) cause = CauseStatsClearRunning;
        else if (addr_i inside {ZqRegHistSelect, ZqRegHistOffset, ZqRegHistShift})
          cause = CauseHistSettingUnfrozen;
        else if (addr_i == ZqRegMomentSelect) cause = CauseMomentSelectUnfrozen;
        else if ((addr_i & WindowMask) == ZqRegHistBase) cause = CauseHistReadUnfrozen;
        else if ((addr_i & WindowMask) == ZqRegCaptureBase) cause = CauseCaptureReadRunning;
        else cause = CauseOtherStats;
      end else if (write_i && map_i && collision_i) cause = CauseMapCollision;
      else if (write_i && ctrl_i && wdata_i[CtrlEnable] && !dense_i) cause = CauseEnableNotDense;
      else if (write_i && ctrl_i && wdata_i[CtrlRestart] && !drained_i) cause = CauseRestartBusy;
      else cause = CauseUnknown;
    end
  end

  covergroup cg_slverr @(posedge clk_i);
    cp_cause: coverpoint cause iff (rst_ni) {
      bins read_unlisted = {CauseReadUnlisted};
      bins write_unlisted = {CauseWriteUnlisted};
      bins strobe = {CauseStrobe};
      bins read_only = {CauseReadOnly};
      bins timeout_zero = {CauseTimeoutZero};
      bins depth_range = {CauseDepthRange};
      bins param_state_3 = {CauseParamState};
      bins moment_select_value = {CauseMomentSelectValue};
      bins static_not_drained = {CauseStaticBusy};
      bins shadow_swap_pending = {CauseShadowPending};
      bins swap_pending = {CauseSwapPending};
      bins stats_clear_running = {CauseStatsClearRunning};
      bins hist_setting_unfrozen = {CauseHistSettingUnfrozen};
      bins moment_select_unfrozen = {CauseMomentSelectUnfrozen};
      bins hist_read_unfrozen = {CauseHistReadUnfrozen};
      bins capture_read_running = {CauseCaptureReadRunning};
      bins map_collision = {CauseMapCollision};
      bins enable_not_dense = {CauseEnableNotDense};
      bins restart_not_drained = {CauseRestartBusy};
    }
  endgroup

  cg_slverr slverr_cover = new();

endmodule

// BINDS
bind zq_feedback tb_cover_status u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .fb_i  (fb_o)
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
