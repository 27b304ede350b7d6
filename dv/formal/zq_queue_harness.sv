// Round queue and frame emitter under a free handover, with the round buffer's reads left open.
module zq_queue_harness
  import zq_pkg::*;
#(
    parameter int unsigned OutBeats = 8,
    parameter int unsigned Checks = 2,
    parameter int unsigned MaxDepth = 3,
    parameter int unsigned MaxSpan = 3,
    parameter int unsigned JobWait = 3,  // cycles an offered job waits for the emitter, at most
    parameter bit Order = 1'b1  // order and drop properties, else frame and job properties
) (
    input logic clk_i,
    input logic rst_ni,

    // handover
    input logic                close_valid_i,
    input logic                close_skip_i,
    input logic [ ZqSlotW-1:0] close_slot_i,
    input logic [         1:0] close_span_i,
    input logic                close_final_i,
    input logic [ZqCountW-1:0] close_arrived_i,

    // configuration, held after reset
    input logic [ZqCountW-1:0] data_count_i,
    input logic [ZqDepthW-1:0] depth_i,

    // round buffer and decoder
    input logic                           head_done_i,
    input logic [4*$bits(zq_entry_t)-1:0] word_i,
    input logic [          2**ZqPosW-1:0] mask_i,
    input logic                           out_ready_i
);

  localparam zq_cfg_t Cfg = '{
      build: ZqBuildIq,
      channels: ZqCfgIq.channels,
      lanes: ZqCfgIq.lanes,
      open_rounds: ZqCfgIq.open_rounds,
      held_rounds: ZqCfgIq.held_rounds,
      round_slots: ZqCfgIq.round_slots,
      frame_positions: ZqCfgIq.frame_positions,
      max_depth: MaxDepth,
      out_fifo_depth: OutBeats
  };
  localparam int unsigned SlotW = $clog2(Cfg.round_slots);
  localparam int unsigned BeatW = $clog2(OutBeats + 1);
  localparam int unsigned CountW = 8;

  // RESET AND HELD SETTINGS
  logic started_q = 1'b0;
  logic [ZqCountW-1:0] data_count_q;
  logic [ZqDepthW-1:0] depth_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    data_count_q <= data_count_i;
    depth_q <= depth_i;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (data_count_i <= ZqCountW'(Checks));
    assume (depth_i >= ZqDepthW'(1) && depth_i <= ZqDepthW'(MaxDepth));
    if (started_q) begin
      assume (data_count_i == data_count_q);
      assume (depth_i == depth_q);
    end
  end

  // HANDOVER IN ROUND ORDER
  // Rounds are handed over from 0 on, each once. A skip names up to MaxSpan + 1 rounds.
  zq_round_t handed_q;
  zq_close_t close;

  always_comb begin
    close = '0;
    close.kind = close_skip_i ? ZqCloseSkip : ZqCloseRound;
    close.slot = close_slot_i;
    assume (close_slot_i == '0);
    assume (close_arrived_i == '0);
    close.round = handed_q;
    close.last = close_skip_i ? handed_q + zq_round_t'(close_span_i) : handed_q;
    close.final_round = close_final_i;
    close.arrived = close_arrived_i;
    assume (close_span_i <= 2'(MaxSpan));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_q <= '0;
    end else if (close_valid_i) begin
      handed_q <= close.last + zq_round_t'(1);
    end
  end

  // DESIGN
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
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ZqCountW-1:0] job_arrived;
  zq_round_t next_emit;
  logic queue_busy;
  logic emitter_busy;
  logic [ZqAxisDataW-1:0] beat_data;
  logic frame_written;
  logic gap_written;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dropped;
  logic beat_pop;
  logic [BeatW-1:0] out_count_q;
  logic word_read;
  logic [SlotW+ZqPosW-3:0] word_addr;
  logic mask_read;
  logic [SlotW-1:0] mask_slot;
  zq_round_t read_round;
  logic read_busy;
  logic beat_valid;
  logic beat_last;

  zq_round_queue #(
      .Cfg(Cfg)
  ) u_round_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .close_valid_i   (close_valid_i),
      .close_i         (close),
      .check_count_i   (ZqCountW'(Checks)),
      .data_count_i    (data_count_i),
      .depth_i         (depth_i),
      .round_start_i   ('0),
      .restart_i       (1'b0),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .head_done_i     (head_done_i),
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
      .out_count_i     (out_count_q),
      .out_ready_i     (out_ready_i),
      .next_emit_o     (next_emit),
      .dropped_o       (dropped),
      .busy_o          (queue_busy)
  );

  zq_frame_emitter #(
      .Cfg(Cfg)
  ) u_frame_emitter (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .check_count_i   (ZqCountW'(Checks)),
      .restart_i       (1'b0),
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
      .word_i          (word_i),
      .mask_read_o     (mask_read),
      .mask_slot_o     (mask_slot),
      .mask_i          (mask_i),
      .read_round_o    (read_round),
      .read_busy_o     (read_busy),
      .beat_valid_o    (beat_valid),
      .beat_data_o     (beat_data),
      .beat_last_o     (beat_last),
      .frame_written_o (frame_written),
      .gap_written_o   (gap_written),
      .busy_o          (emitter_busy)
  );

  // OUTPUT FIFO
  assign beat_pop = out_ready_i && out_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count_q + BeatW'(beat_valid) - BeatW'(beat_pop);
    end
  end

  // LEAVING ROUNDS
  // Every round leaves the emitter once, in order, as a frame or inside a gap range.
  logic load;
  zq_round_t gap_span;
  zq_round_t frame_expected;
  zq_round_t leave_next;
  zq_round_t leave_q;

  assign load = job_valid && job_ready;
  assign gap_span = job_gap_last - job_gap_first;
  assign frame_expected = job_gap ? job_gap_last + zq_round_t'(1) : leave_q;
  assign leave_next = job_frame ? job_round + zq_round_t'(1) : job_gap_last + zq_round_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leave_q <= '0;
    end else if (load) begin
      leave_q <= leave_next;
    end
  end

  // DROPS
  // Round tokens handed over and not yet taken or dropped
  logic [CountW-1:0] rounds_q;
  logic round_in;
  logic round_out;

  localparam int unsigned WaitDepth = 32;
  logic [CountW-1:0] tokens_q;  // handed over since reset, saturating

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q <= '0;
    end else if (close_valid_i && tokens_q != '1) begin
      tokens_q <= tokens_q + CountW'(1);
    end
  end

  assign round_in  = close_valid_i && !close_skip_i;
  assign round_out = dropped || (load && job_frame);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rounds_q <= '0;
    end else begin
      rounds_q <= rounds_q + CountW'(round_in) - CountW'(round_out);
    end
  end

  // FRAME CHECKS
  // Check positions read in the current frame, by slice
  logic [CountW-1:0] checks_q;
  logic [CountW-1:0] checks_now;
  logic [CountW-1:0] slice_checks;
  logic frame_read_q;
  logic [ZqPosW-3:0] group;
  logic [ZqPosW-3:0] group_q;

  assign group = word_addr[ZqPosW-3:0];
  always_comb begin
    slice_checks = '0;
    for (int unsigned l = 0; l < 4; l++) begin
      if ({group, 2'(l)} < ZqPosW'(Checks)) begin
        slice_checks = slice_checks + CountW'(1);
      end
    end
  end
  assign checks_now = (mask_read ? '0 : checks_q) + (word_read ? slice_checks : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_q <= '0;
      frame_read_q <= 1'b0;
      group_q <= '0;
    end else begin
      if (mask_read || word_read) begin
        checks_q <= checks_now;
        group_q  <= group;
      end
      if (mask_read) begin
        frame_read_q <= 1'b1;
      end else if (load) begin
        frame_read_q <= 1'b0;
      end
    end
  end

  // JOB ACCEPTANCE
  // Cycles that an offered job has waited for the emitter
  logic [CountW-1:0] offered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= '0;
    end else if (!job_valid || job_ready) begin
      offered_q <= '0;
    end else if (offered_q != '1) begin
      offered_q <= offered_q + CountW'(1);
    end
  end

  // CHECK POSITIONS OF EACH SLICE
  // Read from inside the emitter, since only the stored values tell checks from data.
  logic frame_slice;
  logic [3:0] slice_check;
  logic [3:0] slice_check_expected;

  assign frame_slice = u_frame_emitter.issue && !u_frame_emitter.gap_q;
  assign slice_check = u_frame_emitter.issue_slice.check;

  always_comb begin
    for (int unsigned l = 0; l < 4; l++) begin
      slice_check_expected[l] = {u_frame_emitter.issue_slice.group, 2'(l)} < ZqPosW'(Checks);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && Order) begin
      if (load && job_gap) begin
        assert (job_gap_first == leave_q);
        assert (job_gap_rounds == gap_span + zq_round_t'(1));
      end
      if (load && job_frame) begin
        assert (job_round == frame_expected);
      end
      if (load) begin
        assert (round_diff(handed_q, leave_next) >= 0);
      end

      // Only the oldest round is dropped, and only while more than DEPTH rounds are held or
      // the queue is crowded.
      if (dropped) begin
        assert (round_diff(job_round, leave_q) >= 0);
        assert (round_diff(handed_q, job_round) > 0);
        assert (tokens_q >= CountW'(WaitDepth - 1) || rounds_q > CountW'(depth_i));
      end
    end

    if (rst_ni && !Order) begin
      assert (job_valid -> (job_gap || job_frame));
      assert (!(beat_valid && out_count_q == BeatW'(OutBeats) && !beat_pop));
      assert (offered_q < CountW'(JobWait));

      // Checks are read once each, in their frame's first slices
      if (frame_slice) begin
        assert (slice_check == slice_check_expected);
      end
      if (word_read && !mask_read) begin
        assert (group == group_q + (ZqPosW - 2)'(1));
      end
      if (load && (frame_read_q || mask_read)) begin
        assert (checks_now == CountW'(Checks));
      end
      assert (!(word_read && !frame_read_q && !mask_read));
      assert (!(mask_read && (!word_read || group != '0)));
      assert (!(read_busy && read_round != leave_q - zq_round_t'(1) && frame_read_q));
    end
  end

endmodule
