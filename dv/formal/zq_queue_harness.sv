// Round queue and frame emitter under a free handover, with the round buffer's reads left open.
module zq_queue_harness
  import zq_pkg::*;
#(
    parameter int unsigned OutBeats = 8,
    parameter int unsigned Checks = 2,
    parameter int unsigned MaxDepth = 3,
    parameter int unsigned MaxSpan = 3,
    parameter int unsigned JobWait = 3,  // cycles an offered job waits for the emitter, at most
    parameter int unsigned HeadWait = OutBeats + 12,  // cycles a waiting head round stays, ready
    parameter bit Order = 1'b1,  // order and drop properties, else frame and job properties
    parameter bit Induct = 1'b1  // order invariants, else the checks against the newest round
) (
    input logic clk_i,
    input logic rst_ni,

    // handover
    input logic                close_valid_i,
    input logic        close_skip_i,
    input logic [ 1:0] close_span_i,
    input logic        close_final_i,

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
    close.round = handed_q;
    close.last = close_skip_i ? handed_q + zq_round_t'(close_span_i) : handed_q;
    close.final_round = close_final_i;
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

  // WAITING TOKENS
  // A token waits from 21 cycles after its handover until it leaves the head of the queue.
  localparam int unsigned Delay = ZqLaneLatency + 1;
  localparam int unsigned WaitDepth = 32;
  localparam int unsigned BodyDepth = WaitDepth - 1;
  localparam int unsigned PtrW = $clog2(BodyDepth);
  localparam int unsigned WaitW = $clog2(WaitDepth + 1);
  localparam int unsigned GapW = ZqRoundW + 1;
  localparam logic [GapW-1:0] GapCap = GapW'(2 ** ZqRoundW);

  logic [Delay-1:0] delay_q;
  logic [Delay-1:0] delay_round_q;
  logic [WaitW-1:0] waiting_tokens_q;
  logic [WaitW-1:0] waiting_rounds_q;
  logic skip_left;
  logic token_left;
  logic round_left;

  assign skip_left  = u_round_queue.skip;
  assign round_left = dropped || (load && job_frame);
  assign token_left = skip_left || round_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
      delay_round_q <= '0;
      waiting_tokens_q <= '0;
      waiting_rounds_q <= '0;
    end else begin
      delay_q <= {delay_q[Delay-2:0], close_valid_i};
      delay_round_q <= {delay_round_q[Delay-2:0], close_valid_i && !close_skip_i};
      waiting_tokens_q <= waiting_tokens_q + WaitW'(delay_q[Delay-1]) - WaitW'(token_left);
      waiting_rounds_q <= waiting_rounds_q + WaitW'(delay_round_q[Delay-1]) - WaitW'(round_left);
    end
  end

  // Rounds in the pending gap range, counted from the rounds that leave into it
  logic [GapW-1:0] gap_count_q;
  logic [GapW-1:0] gap_base;
  logic [GapW-1:0] gap_added;
  logic [GapW:0] gap_sum;
  logic [ZqRoundW-1:0] gap_expected;

  assign gap_base = job_gap ? gap_count_q : '0;
  assign gap_added = skip_left ?
      GapW'(zq_round_t'(u_round_queue.head_q.last - u_round_queue.head_q.round)) + GapW'(1) :
      GapW'(1);
  assign gap_sum = {1'b0, gap_base} + {1'b0, gap_added};
  assign gap_expected = gap_count_q >= GapCap ? '1 : gap_count_q[ZqRoundW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_count_q <= '0;
    end else if (skip_left || dropped) begin
      gap_count_q <= gap_sum > {1'b0, GapCap} ? GapCap : gap_sum[GapW-1:0];
    end
  end

  // ROUND CHAIN
  // Induction invariants, each between neighbouring tokens: the head, the second register, the
  // waiting FIFO and the delay line hold tokens whose rounds follow each other from the next
  // round to emit up to the next round to hand over. Reads the queue's registers and FIFO
  // storage. Each delay stage keeps the next round to hand over as it was when the stage was
  // written.

  function automatic zq_round_t token_end(zq_close_t token);
    return (token.kind == ZqCloseSkip ? token.last : token.round) + zq_round_t'(1);
  endfunction

  function automatic logic token_sized(zq_close_t token, logic [ZqRoundW-1:0] rounds);
    zq_round_t span;
    span = token.last - token.round;
    if (token.kind == ZqCloseSkip) begin
      return span <= zq_round_t'(MaxSpan) && rounds == span + zq_round_t'(1);
    end
    return rounds == ZqRoundW'(1);
  endfunction

  zq_round_t handed_before_q[Delay];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Delay; i++) begin
        handed_before_q[i] <= '0;
      end
    end else begin
      handed_before_q[0] <= handed_q;
      for (int unsigned i = 1; i < Delay; i++) begin
        handed_before_q[i] <= handed_before_q[i-1];
      end
    end
  end

  logic [PtrW-1:0] body_rptr;
  logic [PtrW-1:0] body_wptr;
  logic [PtrW-1:0] body_youngest;
  logic [WaitW-1:0] body_count;
  logic [WaitW-1:0] body_end_sum;
  logic [WaitW-1:0] body_end_ptr;
  logic [BodyDepth-1:0] body_held;
  logic [BodyDepth-1:0] body_linked;
  logic [BodyDepth-1:0] body_sized;
  logic [Delay-1:0] delay_linked;
  logic [Delay-1:0] delay_sized;
  zq_round_t second_start;
  zq_round_t body_start;
  zq_round_t queue_end;

  assign body_rptr = u_round_queue.u_waiting.g_flop.rptr_q;
  assign body_wptr = u_round_queue.u_waiting.g_flop.wptr_q;
  assign body_youngest = body_wptr == '0 ? PtrW'(BodyDepth - 1) : body_wptr - PtrW'(1);
  assign body_count = WaitW'(u_round_queue.u_waiting.count_q);
  assign body_end_sum = WaitW'(body_rptr) + body_count;
  assign body_end_ptr = body_end_sum >= WaitW'(BodyDepth) ? body_end_sum - WaitW'(BodyDepth) :
      body_end_sum;

  assign second_start = u_round_queue.head_valid_q ? token_end(u_round_queue.head_q) :
      u_round_queue.next_emit_q;
  assign body_start = u_round_queue.second_valid_q ? token_end(u_round_queue.second_q) :
      second_start;
  assign queue_end = body_count != '0 ?
      token_end(u_round_queue.u_waiting.g_flop.mem_q[body_youngest].token) : body_start;

  always_comb begin
    // FIFO entries by storage index, each against the entry written before it
    for (int unsigned i = 0; i < BodyDepth; i++) begin
      logic [WaitW-1:0] offset;
      offset = WaitW'(i) >= WaitW'(body_rptr) ? WaitW'(i) - WaitW'(body_rptr) :
          WaitW'(i) + WaitW'(BodyDepth) - WaitW'(body_rptr);
      body_held[i] = offset < body_count;
      body_sized[i] = token_sized(
          u_round_queue.u_waiting.g_flop.mem_q[i].token, u_round_queue.u_waiting.g_flop.mem_q[i].rounds
      );
      body_linked[i] = u_round_queue.u_waiting.g_flop.mem_q[i].token.round ==
          (offset == '0 ? body_start :
           token_end(u_round_queue.u_waiting.g_flop.mem_q[(i+BodyDepth-1)%BodyDepth].token));
    end

    // Delay stages, each against the next round to hand over when it was written
    for (int unsigned i = 0; i < Delay; i++) begin
      delay_linked[i] = u_round_queue.delay_token_q[i].round == handed_before_q[i];
      delay_sized[i] = u_round_queue.delay_token_q[i].kind == ZqCloseRound ||
          zq_round_t'(u_round_queue.delay_token_q[i].last - u_round_queue.delay_token_q[i].round)
          <= zq_round_t'(MaxSpan);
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

  // HEAD PROGRESS
  // Cycles that a waiting round has stayed at the head with the decoder ready
  logic [CountW-1:0] head_wait_q;
  logic head_waiting;

  assign head_waiting = u_round_queue.head_round && head_done_i && !u_round_queue.wait_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_wait_q <= '0;
    end else if (!head_waiting || !out_ready_i) begin
      head_wait_q <= '0;
    end else if (head_wait_q != '1) begin
      head_wait_q <= head_wait_q + CountW'(1);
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

  // COVERED CASES
  // Times the waiting FIFO's write pointer has wrapped, and whether all 31 entries of the
  // queue ahead of the head's drop were filled.
  logic [1:0] body_wraps_q;
  logic queue_filled_q;
  logic body_push;

  assign body_push = u_round_queue.body_push && u_round_queue.body_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_wraps_q   <= '0;
      queue_filled_q <= 1'b0;
    end else begin
      if (body_push && body_wptr == PtrW'(BodyDepth - 1) && body_wraps_q != '1) begin
        body_wraps_q <= body_wraps_q + 2'd1;
      end
      if (u_round_queue.wait_count == WaitW'(WaitDepth - 1)) begin
        queue_filled_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_frame : cover (load && job_frame);
      c_gap_range : cover (load && job_gap && job_gap_rounds > ZqRoundW'(1));
      c_depth_drop : cover (dropped && waiting_tokens_q < WaitW'(WaitDepth - 1));
      c_full_drop : cover (dropped && waiting_tokens_q == WaitW'(WaitDepth - 1));
      c_full_wrapped : cover (queue_filled_q && body_wraps_q == 2'd2);
      c_head_wait : cover (head_wait_q == CountW'(2));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && Order) begin
      if (load && job_gap) begin
        assert (job_gap_first == leave_q);
        assert (job_gap_rounds == gap_expected);
        if (gap_count_q < GapW'(2 ** (ZqRoundW - 1))) begin
          assert (job_gap_rounds == gap_span + zq_round_t'(1));
        end
      end
      if (load && job_frame) begin
        assert (job_round == frame_expected);
      end
      if (load && !Induct) begin
        assert (round_diff(handed_q, leave_next) >= 0);
      end

      // Only the oldest round is dropped, and only while more than DEPTH rounds wait or the
      // queue is one short of full.
      if (dropped) begin
        assert (!load || !job_frame);
        assert (job_round == frame_expected);
        if (!Induct) begin
          assert (round_diff(handed_q, job_round) > 0);
        end
        assert (waiting_tokens_q >= WaitW'(WaitDepth - 1) ||
                (head_done_i && waiting_rounds_q > WaitW'(depth_i)));
      end
    end

    // Induction invariants
    if (rst_ni && Order && Induct) begin
      assert (u_round_queue.delay_valid_q == delay_q);
      for (int unsigned i = 0; i < Delay; i++) begin
        assert (delay_round_q[i] ==
                (delay_q[i] && u_round_queue.delay_token_q[i].kind == ZqCloseRound));
        if (delay_q[i]) begin
          assert (delay_linked[i] && delay_sized[i]);
        end
      end
      for (int unsigned i = 0; i + 1 < Delay; i++) begin
        assert (handed_before_q[i] == (delay_q[i+1] ?
                token_end(u_round_queue.delay_token_q[i+1]) : handed_before_q[i+1]));
      end
      assert (handed_q == (delay_q[0] ? token_end(u_round_queue.delay_token_q[0]) :
                                        handed_before_q[0]));
      assert (queue_end == handed_before_q[Delay-1]);
      assert (u_round_queue.incoming_rounds_q ==
              (u_round_queue.delay_token_q[Delay-1].kind == ZqCloseSkip ?
               u_round_queue.delay_token_q[Delay-1].last -
               u_round_queue.delay_token_q[Delay-1].round + zq_round_t'(1) : zq_round_t'(1)));

      if (u_round_queue.head_valid_q) begin
        assert (u_round_queue.head_q.round == u_round_queue.next_emit_q);
        assert (token_sized(u_round_queue.head_q, u_round_queue.head_rounds_q));
      end else begin
        assert (!u_round_queue.second_valid_q && body_count == '0);
      end
      if (u_round_queue.second_valid_q) begin
        assert (u_round_queue.second_q.round == second_start);
        assert (token_sized(u_round_queue.second_q, u_round_queue.second_rounds_q));
      end
      for (int unsigned i = 0; i < BodyDepth; i++) begin
        if (body_held[i]) begin
          assert (body_linked[i] && body_sized[i]);
        end
      end

      assert (body_count <= WaitW'(BodyDepth));
      assert (body_rptr < PtrW'(BodyDepth) && body_wptr < PtrW'(BodyDepth));
      assert (u_round_queue.u_waiting.full_q == (body_count == WaitW'(BodyDepth)));
      assert (u_round_queue.u_waiting.empty_q == (body_count == '0));
      assert (body_end_ptr == WaitW'(body_wptr));
      assert (u_round_queue.wait_count <= WaitW'(WaitDepth - 1));
      assert (u_round_queue.wait_count == waiting_tokens_q);
      assert (u_round_queue.wait_rounds_q == waiting_rounds_q);
      if (job_gap) begin
        assert (u_round_queue.gap_last_q + zq_round_t'(1) == u_round_queue.next_emit_q);
        assert (job_gap_first == leave_q);
        assert (job_gap_rounds == gap_expected);
        assert (gap_count_q != '0 && gap_count_q <= GapCap);
        if (gap_count_q < GapCap) begin
          assert (gap_count_q[ZqRoundW-1:0] == gap_span + zq_round_t'(1));
        end
      end else begin
        assert (u_round_queue.next_emit_q == leave_q);
      end
    end

    if (rst_ni && !Order) begin
      assert (job_valid -> (job_gap || job_frame));
      assert (!(beat_valid && out_count_q == BeatW'(OutBeats) && !beat_pop));
      assert (offered_q < CountW'(JobWait));
      assert (head_wait_q < CountW'(HeadWait));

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
