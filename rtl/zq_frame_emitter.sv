// Detector and gap frame pipeline of the assembler, one beat a clock.
module zq_frame_emitter #(
    parameter zq_pkg::zq_cfg_t Cfg = zq_pkg::ZqCfgIq,
    localparam int unsigned SlotW = $clog2(Cfg.round_slots),
    localparam int unsigned BeatW = $clog2(Cfg.out_fifo_depth + 1),
    localparam int unsigned MaskW = 2 ** zq_pkg::ZqPosW,
    localparam int unsigned GroupW = zq_pkg::ZqPosW - 2,
    localparam int unsigned DataW = 4 * $bits(zq_pkg::zq_entry_t)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [zq_pkg::ZqCountW-1:0] check_count_i,
    input logic                        restart_i,

    // jobs from the round queue
    input  logic                                     job_valid_i,
    output logic                                     job_ready_o,
    input  logic                                     job_gap_i,
    input  zq_pkg::zq_round_t                        job_gap_first_i,
    input  zq_pkg::zq_round_t                        job_gap_last_i,
    input  logic              [zq_pkg::ZqRoundW-1:0] job_gap_rounds_i,
    input  logic                                     job_frame_i,
    input  zq_pkg::zq_round_t                        job_round_i,
    input  logic              [           SlotW-1:0] job_slot_i,
    input  logic                                     job_final_i,
    input  logic              [zq_pkg::ZqCountW-1:0] job_count_i,
    input  logic              [           BeatW-1:0] job_beats_i,

    // round buffer reads
    output logic                                 word_read_o,
    output logic              [SlotW+GroupW-1:0] word_addr_o,
    input  logic              [       DataW-1:0] word_i,
    output logic                                 mask_read_o,
    output logic              [       SlotW-1:0] mask_slot_o,
    input  logic              [       MaskW-1:0] mask_i,
    output zq_pkg::zq_round_t                    read_round_o,
    output logic                                 read_busy_o,

    // beats to the output FIFO
    output logic                           beat_valid_o,
    output logic [zq_pkg::ZqAxisDataW-1:0] beat_data_o,
    output logic                           beat_last_o,
    output logic                           frame_written_o,
    output logic                           gap_written_o,
    output logic                           busy_o
);

  import zq_pkg::*;

  localparam int unsigned Lanes = 4;
  localparam int unsigned EntryW = $bits(zq_entry_t);
  localparam int unsigned SliceW = GroupW + 1;
  localparam int unsigned BoxplusStages = 3;

  typedef struct packed {
    logic                gap;
    logic                first;
    logic                last;
    logic                erase_after;
    logic [GroupW-1:0]   group;
    logic [Lanes-1:0]    check;
    logic [Lanes-1:0]    data;
    zq_header_t          header;
    zq_round_t           gap_last;
    logic [ZqRoundW-1:0] gap_rounds;
  } slice_t;

  typedef struct packed {
    logic    leak;
    logic    erased;
    zq_llr_t value;
  } measure_t;

  // CURRENT JOB
  logic [BeatW:0] remaining_q;
  logic gap_q;
  zq_round_t gap_first_q;
  zq_round_t gap_last_q;
  logic [ZqRoundW-1:0] gap_rounds_q;
  zq_round_t round_q;
  logic [SlotW-1:0] slot_q;
  logic final_q;
  logic [ZqCountW-1:0] count_q;
  logic [SliceW-1:0] slice_q;
  logic [SliceW-1:0] last_slice_q;

  logic load;
  logic issue;

  assign job_ready_o = remaining_q <= (BeatW + 1)'(1);
  assign load = job_valid_i && job_ready_o;
  assign issue = remaining_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      gap_q <= 1'b0;
      slice_q <= '0;
      gap_first_q <= '0;
      gap_last_q <= '0;
      gap_rounds_q <= '0;
      round_q <= '0;
      slot_q <= '0;
      final_q <= 1'b0;
      count_q <= '0;
      last_slice_q <= '0;
    end else if (load) begin
      remaining_q <= (BeatW + 1)'(job_gap_i) + (job_frame_i ? (BeatW + 1)'(job_beats_i) : '0);
      gap_q <= job_gap_i;
      slice_q <= '0;
      gap_first_q <= job_gap_first_i;
      gap_last_q <= job_gap_last_i;
      gap_rounds_q <= job_gap_rounds_i;
      round_q <= job_round_i;
      slot_q <= job_slot_i;
      final_q <= job_final_i;
      count_q <= job_count_i;
      last_slice_q <= SliceW'(job_beats_i - BeatW'(1));
    end else if (issue) begin
      remaining_q <= remaining_q - (BeatW + 1)'(1);
      gap_q <= 1'b0;
      if (!gap_q) begin
        slice_q <= slice_q + SliceW'(1);
      end
    end
  end

  // SLICE ISSUE
  // Positions run past 255 in the last slice of a 256-entry frame.
  logic [Lanes-1:0][ZqCountW:0] position;
  slice_t issue_slice;
  logic [Lanes-1:0] issue_read;

  for (genvar l = 0; l < Lanes; l++) begin : g_position
    assign position[l] = {1'b0, slice_q, 2'(l)};
  end

  always_comb begin
    issue_slice = '0;
    issue_slice.gap = gap_q;
    issue_slice.group = slice_q[GroupW-1:0];
    if (gap_q) begin
      issue_slice.first = 1'b1;
      issue_slice.last = 1'b1;
      issue_slice.erase_after = 1'b1;
      issue_slice.header.round = gap_first_q;
      issue_slice.header.kind = ZqFrameGap;
      issue_slice.gap_last = gap_last_q;
      issue_slice.gap_rounds = gap_rounds_q;
    end else begin
      issue_slice.first = slice_q == '0;
      issue_slice.last = slice_q == last_slice_q;
      issue_slice.erase_after = final_q && issue_slice.last;
      issue_slice.header.round = round_q;
      issue_slice.header.count = count_q;
      issue_slice.header.kind = final_q ? ZqFrameFinal : ZqFrameDetector;
      for (int unsigned l = 0; l < Lanes; l++) begin
        issue_slice.check[l] = position[l] < (ZqCountW + 1)'(check_count_i);
        issue_slice.data[l]  = !issue_slice.check[l] && position[l] < (ZqCountW + 1)'(count_q);
      end
    end
  end

  assign issue_read   = issue_slice.check | issue_slice.data;
  assign word_read_o  = issue && !gap_q && (|issue_read);
  assign word_addr_o  = {slot_q, slice_q[GroupW-1:0]};
  assign mask_read_o  = issue && !gap_q && slice_q == '0;
  assign mask_slot_o  = slot_q;
  assign read_round_o = round_q;
  assign read_busy_o  = remaining_q > (BeatW + 1)'(gap_q);

  // STAGE 1: RAM DATA
  logic s1_valid_q;
  slice_t s1_q;

  // STAGE 2: MEASUREMENTS AND PREV ACCESS
  logic s2_valid_q;
  slice_t s2_q;
  logic [Lanes*EntryW-1:0] s2_word_q;
  logic [Lanes-1:0] s2_mask_q;

  // STAGE 3 TO 6: BOXPLUS
  logic [BoxplusStages:0] box_valid_q;
  slice_t box_q[BoxplusStages+1];
  measure_t [Lanes-1:0] box_cur_q[BoxplusStages+1];
  zq_llr_t [Lanes-1:0] s3_prev_value_q;
  logic [Lanes-1:0] s3_prev_erased_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      box_valid_q <= '0;
    end else begin
      s1_valid_q  <= issue;
      s2_valid_q  <= s1_valid_q;
      box_valid_q <= {box_valid_q[BoxplusStages-1:0], s2_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q <= issue_slice;
    s2_q <= s1_q;
    s2_word_q <= word_i;
    s2_mask_q <= mask_i[s1_q.group*Lanes+:Lanes];
  end

  measure_t [Lanes-1:0] current;
  zq_llr_t [Lanes-1:0] current_value;
  logic [Lanes-1:0] current_erased;
  zq_llr_t [Lanes-1:0] prev_value;
  logic [Lanes-1:0] prev_erased;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      // The reserved bits of a stored entry are zero and not read.
      /* verilator lint_off UNUSEDSIGNAL */
      zq_entry_t stored;
      /* verilator lint_on UNUSEDSIGNAL */
      stored = s2_word_q[l*EntryW+:EntryW];
      if (s2_mask_q[l]) begin
        current[l].leak   = stored.leak;
        current[l].erased = stored.erasure;
        current[l].value  = stored.value;
      end else begin
        current[l].leak   = 1'b0;
        current[l].erased = 1'b1;
        current[l].value  = '0;
      end
      current_value[l]  = current[l].value;
      current_erased[l] = current[l].erased;
    end
  end

  // Each check position is read and rewritten at the same edge, so a frame that follows
  // in the next cycle already reads this frame's measurements.
  zq_prev_store #(
      .Positions(MaskW),
      .Lanes    (Lanes)
  ) u_prev (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .access_i(s2_valid_q && !s2_q.gap),
      .group_i (s2_q.group),
      .write_i (s2_q.check),
      .value_i (current_value),
      .erased_i(current_erased),
      .value_o (prev_value),
      .erased_o(prev_erased),
      .erase_i (restart_i || (s2_valid_q && s2_q.erase_after))
  );

  always_ff @(posedge clk_i) begin
    box_q[0] <= s2_q;
    box_cur_q[0] <= current;
    s3_prev_value_q <= prev_value;
    s3_prev_erased_q <= prev_erased;
    for (int unsigned i = 1; i <= BoxplusStages; i++) begin
      box_q[i] <= box_q[i-1];
      box_cur_q[i] <= box_cur_q[i-1];
    end
  end

  zq_llr_t [Lanes-1:0] detector_value;
  logic [Lanes-1:0] detector_erased;

  for (genvar l = 0; l < Lanes; l++) begin : g_boxplus
    zq_boxplus u_boxplus (
        .clk_i     (clk_i),
        .a_i       (box_cur_q[0][l].value),
        .a_erased_i(box_cur_q[0][l].erased),
        .b_i       (s3_prev_value_q[l]),
        .b_erased_i(s3_prev_erased_q[l]),
        .value_o   (detector_value[l]),
        .erased_o  (detector_erased[l])
    );
  end

  // PACKING
  // The group and erase flags of a slice are spent in stage 2.
  /* verilator lint_off UNUSEDSIGNAL */
  slice_t pack_slice;
  /* verilator lint_on UNUSEDSIGNAL */
  measure_t [Lanes-1:0] pack_cur;
  zq_entry_t [Lanes-1:0] entry;
  logic [2*EntryW-1:0] upper_q;
  logic [ZqAxisDataW-1:0] beat;

  assign pack_slice = box_q[BoxplusStages];
  assign pack_cur   = box_cur_q[BoxplusStages];

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      entry[l] = '0;
      if (pack_slice.check[l]) begin
        entry[l].leak = pack_cur[l].leak;
        entry[l].erasure = detector_erased[l];
        entry[l].value = detector_value[l];
      end else if (pack_slice.data[l]) begin
        entry[l].leak = pack_cur[l].leak;
        entry[l].erasure = pack_cur[l].erased;
        entry[l].value = pack_cur[l].value;
      end
    end
  end

  always_comb begin
    if (pack_slice.gap) begin
      beat = {pack_slice.gap_rounds, pack_slice.gap_last, pack_slice.header};
    end else if (pack_slice.first) begin
      beat = {entry[1], entry[0], pack_slice.header};
    end else begin
      beat = {entry[1], entry[0], upper_q};
    end
  end

  logic beat_valid_q;
  logic [ZqAxisDataW-1:0] beat_q;
  logic beat_last_q;
  logic beat_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= box_valid_q[BoxplusStages];
    end
  end

  always_ff @(posedge clk_i) begin
    beat_q <= beat;
    beat_last_q <= pack_slice.last;
    beat_gap_q <= pack_slice.gap;
    if (box_valid_q[BoxplusStages] && !pack_slice.gap) begin
      upper_q <= {entry[3], entry[2]};
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_data_o = beat_q;
  assign beat_last_o = beat_last_q;
  assign frame_written_o = beat_valid_q && beat_last_q && !beat_gap_q;
  assign gap_written_o = beat_valid_q && beat_gap_q;
  assign busy_o = issue || s1_valid_q || s2_valid_q || (|box_valid_q) || beat_valid_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned TallyW = ZqCountW + 1;

  logic [TallyW-1:0] checks_q;
  logic [TallyW-1:0] entries_q;
  logic [TallyW-1:0] checks_base;
  logic [TallyW-1:0] entries_base;
  logic [TallyW-1:0] checks_now;
  logic [TallyW-1:0] entries_now;
  logic frame_slice;
  logic frame_ends;
  logic checks_wrong;
  logic entries_wrong;
  logic beats_short;

  assign frame_slice = issue && !gap_q;
  assign frame_ends = frame_slice && issue_slice.last;
  assign checks_base = issue_slice.first ? '0 : checks_q;
  assign entries_base = issue_slice.first ? '0 : entries_q;
  assign checks_now = checks_base + TallyW'($countones(issue_slice.check));
  assign entries_now = entries_base + TallyW'($countones(issue_read));
  assign checks_wrong = frame_ends && checks_now != TallyW'(check_count_i);
  assign entries_wrong = frame_ends && entries_now != TallyW'(count_q);
  assign beats_short = load && job_frame_i &&
      (BeatW + 2)'(job_beats_i) * 4 < (BeatW + 2)'(job_count_i) + 2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_q  <= '0;
      entries_q <= '0;
    end else if (frame_slice) begin
      checks_q  <= checks_now;
      entries_q <= entries_now;
    end
  end

  a_checks_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !checks_wrong)
  else
    $error(
        "zq_frame_emitter: round %0d has %0d checks, expected %0d",
        round_q,
        checks_now,
        check_count_i
    );

  a_entries_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !entries_wrong)
  else
    $error(
        "zq_frame_emitter: round %0d has %0d entries, expected %0d", round_q, entries_now, count_q
    );

  a_slice_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(frame_slice && slice_q > last_slice_q))
  else $error("zq_frame_emitter: slice %0d past the last slice %0d", slice_q, last_slice_q);

  a_job_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(job_valid_i && !job_gap_i && !job_frame_i))
  else $error("zq_frame_emitter: empty job");

  a_gap_job_rounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load && job_gap_i && job_gap_rounds_i == '0))
  else
    $error(
        "zq_frame_emitter: gap %0d..%0d with no round",
        $sampled(
            job_gap_first_i
        ),
        $sampled(
            job_gap_last_i
        )
    );

  a_frame_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !beats_short)
  else $error("zq_frame_emitter: %0d beats cannot carry %0d entries", job_beats_i, job_count_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
