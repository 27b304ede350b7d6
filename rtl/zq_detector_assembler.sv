// Detector assembler: round buffer, waiting rounds and detector frame output.
module zq_detector_assembler #(
    parameter zq_pkg::zq_cfg_t Cfg = zq_pkg::ZqCfgIq,
    localparam int unsigned MaskW = 2 ** zq_pkg::ZqPosW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               res_valid_i,
    input zq_pkg::zq_result_t res_i,

    input logic                          close_valid_i,
    input zq_pkg::zq_close_t             close_i,
    input logic              [MaskW-1:0] close_mask_i,

    input logic              [zq_pkg::ZqCountW-1:0] check_count_i,
    input logic              [zq_pkg::ZqCountW-1:0] data_count_i,
    input logic              [zq_pkg::ZqDepthW-1:0] depth_i,
    input zq_pkg::zq_round_t                        round_start_i,
    input logic                                     restart_i,

    output zq_pkg::zq_axis_req_t m_axis_det_req_o,
    input  zq_pkg::zq_axis_rsp_t m_axis_det_rsp_i,

    output zq_pkg::zq_round_t       emit_round_o,
    output logic                    busy_o,
    output zq_pkg::zq_counter_inc_t counter_inc_o
);

  import zq_pkg::*;

  localparam int unsigned SlotW = $clog2(Cfg.round_slots);
  localparam int unsigned GroupW = ZqPosW - 2;
  localparam int unsigned BeatW = $clog2(Cfg.out_fifo_depth + 1);
  localparam int unsigned WordW = 4 * $bits(zq_entry_t);

  typedef struct packed {
    logic [ZqAxisDataW-1:0] tdata;
    logic                   tlast;
  } beat_t;

  // STATIC CONFIGURATION
  logic [ZqCountW-1:0] check_count_q;
  logic [ZqCountW-1:0] data_count_q;
  logic [ZqDepthW-1:0] depth_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_count_q <= '0;
      data_count_q <= '0;
      depth_q <= '0;
    end else begin
      check_count_q <= check_count_i;
      data_count_q <= data_count_i;
      depth_q <= depth_i;
    end
  end

  // ROUND BUFFER
  zq_round_t next_emit;
  logic discard;
  zq_inc_t abandoned;
  logic records_busy;
  logic word_read;
  logic [SlotW+GroupW-1:0] word_addr;
  logic [WordW-1:0] word;
  logic mask_read;
  logic [SlotW-1:0] mask_slot;
  logic [MaskW-1:0] mask;
  zq_round_t read_round;
  logic read_busy;
  logic start_valid;

  logic job_valid;
  logic job_ready;
  logic job_gap;
  zq_round_t job_gap_first;
  zq_round_t job_gap_last;
  logic [ZqRoundW-1:0] job_gap_rounds;
  logic job_frame;
  zq_round_t job_round;
  logic [SlotW-1:0] job_slot;
  logic job_final;
  logic [ZqCountW-1:0] job_count;
  logic [BeatW-1:0] job_beats;
  logic [ZqCountW-1:0] job_arrived;
  logic dropped;
  logic round_leaves;
  logic head_done;

  assign start_valid  = job_valid && job_ready && job_frame;
  assign round_leaves = start_valid || dropped;

  zq_round_buffer #(
      .Cfg(Cfg)
  ) u_round_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .res_valid_i    (res_valid_i),
      .res_i          (res_i),
      .next_emit_i    (next_emit),
      .discard_o      (discard),
      .abandoned_o    (abandoned),
      .busy_o         (records_busy),
      .close_valid_i  (close_valid_i),
      .close_i        (close_i),
      .close_mask_i   (close_mask_i),
      .word_read_i    (word_read),
      .word_addr_i    (word_addr),
      .word_o         (word),
      .mask_read_i    (mask_read),
      .mask_slot_i    (mask_slot),
      .mask_o         (mask),
      .read_round_i   (read_round),
      .read_busy_i    (read_busy),
      .start_valid_i  (start_valid),
      .start_round_i  (job_round),
      .start_slot_i   (job_slot),
      .start_arrived_i(job_arrived),
      .leave_valid_i  (round_leaves),
      .leave_slot_i   (job_slot),
      .head_slot_i    (job_slot),
      .head_done_o    (head_done),
      .restart_i      (restart_i)
  );

  // WAITING ROUNDS
  logic beat_pop;
  logic [BeatW-1:0] out_count;
  logic queue_busy;

  zq_round_queue #(
      .Cfg(Cfg)
  ) u_round_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .close_valid_i   (close_valid_i),
      .close_i         (close_i),
      .check_count_i   (check_count_q),
      .data_count_i    (data_count_q),
      .depth_i         (depth_q),
      .round_start_i   (round_start_i),
      .restart_i       (restart_i),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .head_done_i     (head_done),
      .job_gap_o       (job_gap),
      .job_gap_first_o (job_gap_first),
      .job_gap_last_o  (job_gap_last),
      .job_gap_rounds_o(job_gap_rounds),
      .job_frame_o     (job_frame),
      .job_round_o     (job_round),
      .job_slot_o      (job_slot),
      .job_final_o     (job_final),
      .job_count_o     (job_count),
      .job_beats_o     (job_beats),
      .job_arrived_o   (job_arrived),
      .beat_pop_i      (beat_pop),
      .out_count_i     (out_count),
      .out_ready_i     (m_axis_det_rsp_i.tready),
      .next_emit_o     (next_emit),
      .dropped_o       (dropped),
      .busy_o          (queue_busy)
  );

  // FRAME PIPELINE
  logic beat_valid;
  logic [ZqAxisDataW-1:0] beat_data;
  logic beat_last;
  logic frame_written;
  logic gap_written;
  logic emitter_busy;

  zq_frame_emitter #(
      .Cfg(Cfg)
  ) u_frame_emitter (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .check_count_i   (check_count_q),
      .restart_i       (restart_i),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .job_gap_i       (job_gap),
      .job_gap_first_i (job_gap_first),
      .job_gap_last_i  (job_gap_last),
      .job_gap_rounds_i(job_gap_rounds),
      .job_frame_i     (job_frame),
      .job_round_i     (job_round),
      .job_slot_i      (job_slot),
      .job_final_i     (job_final),
      .job_count_i     (job_count),
      .job_beats_i     (job_beats),
      .word_read_o     (word_read),
      .word_addr_o     (word_addr),
      .word_i          (word),
      .mask_read_o     (mask_read),
      .mask_slot_o     (mask_slot),
      .mask_i          (mask),
      .read_round_o    (read_round),
      .read_busy_o     (read_busy),
      .beat_valid_o    (beat_valid),
      .beat_data_o     (beat_data),
      .beat_last_o     (beat_last),
      .frame_written_o (frame_written),
      .gap_written_o   (gap_written),
      .busy_o          (emitter_busy)
  );

  // OUTPUT FIFO AND REGISTER STAGE
  // Frames are only started with credits for every beat, so the push never meets a full FIFO.
  // The FIFO and the skid stage together hold out_fifo_depth beats. A credit returns the cycle
  // after its beat leaves the port, which keeps tready out of the credit sums.
  localparam int unsigned SkidBeats = 2;
  localparam int unsigned FifoBeats = Cfg.out_fifo_depth - SkidBeats;
  localparam int unsigned FifoCntW = $clog2(FifoBeats + 1);
  localparam int unsigned SkidCntW = 2;
  localparam int unsigned FrameBeatsMax = (MaskW + 5) / 4;

  if (Cfg.out_fifo_depth < FrameBeatsMax) begin : g_bad_out_depth
    $error("zq_detector_assembler: the output cannot hold a frame of %0d beats", FrameBeatsMax);
  end

  logic                 out_ready;
  logic                 out_valid;
  beat_t                out_push;
  beat_t                out_beat;
  logic  [FifoCntW-1:0] fifo_count;
  logic                 skid_ready;
  logic                 skid_valid;
  beat_t                skid_beat;
  logic  [SkidCntW-1:0] skid_count;
  logic                 beat_sent;
  logic                 beat_pop_q;

  zq_fifo #(
      .T    (beat_t),
      .Depth(FifoBeats)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (beat_valid),
      .in_ready_o (out_ready),
      .in_data_i  (out_push),
      .out_valid_o(out_valid),
      .out_ready_i(skid_ready),
      .out_data_o (out_beat),
      .count_o    (fifo_count)
  );

  zq_axis_skid #(
      .T(beat_t)
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_valid),
      .in_ready_o (skid_ready),
      .in_data_i  (out_beat),
      .out_valid_o(skid_valid),
      .out_ready_i(m_axis_det_rsp_i.tready),
      .out_data_o (skid_beat),
      .count_o    (skid_count)
  );

  assign out_push  = '{tdata: beat_data, tlast: beat_last};
  assign beat_sent = skid_valid && m_axis_det_rsp_i.tready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_pop_q <= 1'b0;
    end else begin
      beat_pop_q <= beat_sent;
    end
  end

  // Beats held, counting a sent beat until its credit is back
  assign beat_pop  = beat_pop_q;
  assign out_count = BeatW'(fifo_count) + BeatW'(skid_count) + BeatW'(beat_pop_q);

  always_comb begin
    m_axis_det_req_o = '0;
    m_axis_det_req_o.tvalid = skid_valid;
    m_axis_det_req_o.tdata = skid_beat.tdata;
    m_axis_det_req_o.tlast = skid_beat.tlast;
  end

  // STATUS AND COUNTERS
  zq_counter_inc_t counter_inc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_inc_q <= '0;
    end else begin
      counter_inc_q <= '0;
      counter_inc_q[ZqCntFrames] <= zq_inc_t'(frame_written);
      counter_inc_q[ZqCntGapFrames] <= zq_inc_t'(gap_written);
      counter_inc_q[ZqCntDroppedRounds] <= zq_inc_t'(dropped);
      counter_inc_q[ZqCntDiscarded] <= zq_inc_t'(discard) + abandoned;
    end
  end

  assign counter_inc_o = counter_inc_q;
  assign emit_round_o = next_emit;
  assign busy_o = records_busy || queue_busy || emitter_busy;

`ifndef SYNTHESIS
  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned HeaderW = $bits(zq_header_t);
  localparam logic [ZqRoundW-1:0] SerialReach = ZqRoundW'(2 ** (ZqRoundW - 1));

  zq_frame_kind_e push_kind;
  zq_round_t push_round;
  zq_round_t push_gap_last;
  zq_round_t push_last_round;
  logic [ZqRoundW-1:0] push_gap_rounds;
  logic [ZqRoundW-1:0] push_gap_span;
  logic push_gap;
  logic push_frame_start;
  logic push_first_q;
  logic pushed_any_q;
  zq_round_t pushed_round_q;
  logic out_of_order;
  logic gap_split;
  logic gap_empty;
  logic gap_miscounted;

  logic stall_now;
  logic stalled_q;
  zq_axis_req_t stalled_req_q;
  logic stall_broken;
  logic busy_q;
  logic [ZqCountW-1:0] check_count_seen_q;
  logic [ZqCountW-1:0] data_count_seen_q;
  logic [ZqDepthW-1:0] depth_seen_q;
  logic config_moved;
  logic [BeatW:0] beats_held_q;

  assign push_kind = zq_frame_kind_e'(beat_data[1:0]);
  assign push_round = beat_data[HeaderW-1-:ZqRoundW];
  assign push_gap_last = beat_data[HeaderW+:ZqRoundW];
  assign push_last_round = (push_kind == ZqFrameGap) ? push_gap_last : push_round;
  assign push_gap_rounds = beat_data[ZqAxisDataW-1-:ZqRoundW];
  assign push_gap_span = push_gap_last - push_round;
  assign push_frame_start = beat_valid && push_first_q;
  assign push_gap = push_frame_start && push_kind == ZqFrameGap;

  // Frames and gap ranges follow each other with no round between them.
  assign out_of_order = push_frame_start && pushed_any_q &&
      push_round != pushed_round_q + zq_round_t'(1);
  assign gap_split = push_gap && !beat_last;
  assign gap_empty = push_gap && push_gap_rounds == '0;
  assign gap_miscounted = push_gap && push_gap_rounds != '1 && push_gap_span < SerialReach &&
      push_gap_rounds != push_gap_span + ZqRoundW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_first_q   <= 1'b1;
      pushed_any_q   <= 1'b0;
      pushed_round_q <= '0;
    end else begin
      if (beat_valid) begin
        push_first_q <= beat_last;
      end
      if (push_frame_start) begin
        pushed_any_q   <= 1'b1;
        pushed_round_q <= push_last_round;
      end
      if (restart_i) begin
        pushed_any_q <= 1'b0;
      end
    end
  end

  // Beats pushed and not yet sent, from the two handshakes alone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_held_q <= '0;
    end else begin
      beats_held_q <= beats_held_q + (BeatW + 1)'(beat_valid) - (BeatW + 1)'(beat_sent);
    end
  end

  // Registered copies turn the next-cycle rules into single-cycle checks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      stalled_q <= stall_now;
      busy_q <= busy_o;
    end
  end

  always_ff @(posedge clk_i) begin
    stalled_req_q <= m_axis_det_req_o;
    check_count_seen_q <= check_count_i;
    data_count_seen_q <= data_count_i;
    depth_seen_q <= depth_i;
  end

  assign stall_now = m_axis_det_req_o.tvalid && !m_axis_det_rsp_i.tready;
  assign stall_broken = stalled_q && m_axis_det_req_o != stalled_req_q;
  assign config_moved = busy_q && (check_count_i != check_count_seen_q ||
                                   data_count_i != data_count_seen_q || depth_i != depth_seen_q);

  a_axis_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stall_now |=> $stable(m_axis_det_req_o))
  else $error("zq_detector_assembler: m_axis_det changed while stalled");

  a_axis_stable_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stall_broken)
  else $error("zq_detector_assembler: m_axis_det changed while stalled");

  a_out_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(beat_valid && !out_ready))
  else $error("zq_detector_assembler: output FIFO overflow");

  a_frames_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_of_order)
  else
    $error(
        "zq_detector_assembler: frame for round %0d after round %0d", push_round, pushed_round_q
    );

  a_gap_one_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gap_split)
  else
    $error(
        "zq_detector_assembler: gap frame %0d..%0d without tlast",
        $sampled(
            push_round
        ),
        $sampled(
            push_gap_last
        )
    );

  a_gap_rounds_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gap_empty)
  else
    $error(
        "zq_detector_assembler: gap frame %0d..%0d counts no round",
        $sampled(
            push_round
        ),
        $sampled(
            push_gap_last
        )
    );

  a_gap_rounds_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gap_miscounted)
  else
    $error(
        "zq_detector_assembler: gap frame %0d..%0d counts %0d rounds",
        $sampled(
            push_round
        ),
        $sampled(
            push_gap_last
        ),
        $sampled(
            push_gap_rounds
        )
    );

  a_beats_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beats_held_q == (BeatW + 1)'(fifo_count) + (BeatW + 1)'(skid_count))
  else
    $error(
        "zq_detector_assembler: %0d beats pushed and not sent, %0d held",
        beats_held_q,
        (BeatW + 1)'(fifo_count) + (BeatW + 1)'(skid_count)
    );

  a_beats_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {1'b0, out_count} <= (BeatW + 1)'(Cfg.out_fifo_depth))
  else $error("zq_detector_assembler: %0d beats held past the output depth", out_count);

  a_axis_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_det_req_o.tvalid && !m_axis_det_rsp_i.tready |=> m_axis_det_req_o.tvalid)
  else $error("zq_detector_assembler: tvalid dropped before tready");

  a_config_static :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !config_moved)
  else $error("zq_detector_assembler: configuration changed while busy");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
