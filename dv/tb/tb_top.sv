// Top-level testbench of the IQ build, checked against the C reference model.
module tb;
  import zq_pkg::*;
  import tb_pkg::*;
  import tb_sink_pkg::*;
  import tb_stats_pkg::*;

  localparam int Channels = ZqCfgIq.channels;

  // CLOCK, RESET AND CYCLE COUNT
  logic clk = 1'b0;
  logic rst_n = 1'b1;  // falls at time 0, see the initial block
  logic [63:0] cycle;          // rising edges since the last reset release
  longint unsigned total_cycles = 0;
  longint unsigned max_cycles = 3_000_000;

  always #1 clk = !clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 1;
  end

  // DUT
  zq_axil_req_t axil_req;
  zq_axil_rsp_t axil_rsp;
  zq_axis_req_t point_req;
  zq_axis_rsp_t point_rsp;
  zq_axis_req_t det_req;
  zq_axis_rsp_t det_rsp;
  zq_feedback_t fb;

  zq_iq_top dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .s_axil_req_i    (axil_req),
    .s_axil_rsp_o    (axil_rsp),
    .s_axis_iq_req_i (point_req),
    .s_axis_iq_rsp_o (point_rsp),
    .m_axis_det_req_o(det_req),
    .m_axis_det_rsp_i(det_rsp),
    .fb_o            (fb)
  );

  // AGENTS
  tb_axil_master u_axil (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .cycle_i(cycle),
    .req_o  (axil_req),
    .rsp_i  (axil_rsp)
  );

  tb_axis_source u_source (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .cycle_i(cycle),
    .req_o  (point_req),
    .rsp_i  (point_rsp)
  );

  tb_axis_sink u_sink (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (det_req),
    .rsp_o (det_rsp)
  );

  // CHECKER STATE
  int unsigned errors = 0;
  string test_name;

  // configuration as accepted by the block
  logic [31:0] map_word[Channels];
  int check_count = 0;
  int data_count = 0;
  int check_channel[Channels];  // channel of each check index
  int data_channel[Channels];   // channel of each data index
  int unsigned cfg_timeout = ZqTimeoutReset;
  int unsigned cfg_depth = 16;
  logic [15:0] cfg_round_start = '0;
  bit may_accept = 0;             // a CTRL write setting ENABLE has been issued
  bit must_accept = 0;            // ENABLE is set and no write clearing it is issued

  // feedback
  longint fb_latency = -1;
  bit ts_known = 0;
  longint ts_offset = 0;
  int unsigned expected_shot = 0;
  longint unsigned fb_records = 0;
  longint unsigned status_tally[8];
  longint unsigned leak_tally = 0;
  int bank_of_round[int];
  bit accuracy_on = 0;
  bit dump_on = 0;
  fb_log_t fb_log[$];              // records kept for directed checks
  bit keep_fb_log = 0;

  // frames
  tb_frame frames[$];
  tb_frame cur_frame;
  int frame_beat = 0;
  int frame_beats = 0;
  int gap_rounds = 0;              // count of the gap frame being received
  logic [15:0] next_round = '0;
  longint unsigned frame_tally = 0;
  longint unsigned gap_frame_tally = 0;
  longint unsigned gap_round_tally = 0;
  int frames_before_restart = 0;   // frames of the old run queued at a restart
  int prev_value[Channels];
  bit prev_erased[Channels];
  tb_round_recs round_recs[int];

  // resynchronisations, from the statuses
  int unsigned resync_generation = 0;  // resynchronisations seen, never reset
  int unsigned frame_generation = 0;   // generation of the newest frame's records
  bit far_pending = 0;                 // an OUT_OF_RANGE entry waits for its partner
  logic [15:0] far_round;

  // firmware tallies since reset or counter clear
  longint unsigned refused_min = 0;  // refusals the spec counts
  longint unsigned refused_max = 0;  // plus refusals it may count
  longint unsigned swap_tally = 0;

  function automatic void fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  // FEEDBACK RECORDS
  function automatic int position_of(input int channel);
    zq_map_entry_t entry;
    entry = map_word[channel];
    return (entry.role == ZqRoleCheck) ? int'(entry.index) : check_count + int'(entry.index);
  endfunction

  function automatic void on_feedback(input zq_feedback_t record);
    logic [63:0] data;
    logic [63:0] accepted;
    zq_point_t point;
    longint latency;
    int status, llr, hard, leak, erasure, qubit, bank_mask, ambiguous, model_errors;
    int unsigned shot;
    string where;

    if (u_source.acc_data.size() == 0) begin
      fail($sformatf("feedback record with no accepted point (channel %0d round %0d)",
                     record.channel, record.round));
      return;
    end
    data = u_source.acc_data.pop_front();
    accepted = u_source.acc_cycle.pop_front();
    point = data;
    fb_records++;
    where = $sformatf("shot %0d channel %0d round %0d", expected_shot, point.channel, point.round);

    // latency and tags
    latency = longint'(cycle - accepted);
    if (fb_latency < 0) fb_latency = latency;
    else if (latency != fb_latency)
      fail($sformatf("%s: feedback latency %0d, earlier %0d", where, latency, fb_latency));
    if (latency > 24) fail($sformatf("%s: feedback latency %0d over 24", where, latency));
    if (!ts_known) begin
      ts_known = 1;
      ts_offset = longint'(accepted - record.timestamp);
      if (ts_offset < -4 || ts_offset > 8)
        fail($sformatf("%s: timestamp %0d for acceptance cycle %0d", where, record.timestamp,
                       accepted));
    end else if (longint'(accepted - record.timestamp) != ts_offset) begin
      fail($sformatf("%s: timestamp %0d does not follow the acceptance cycle %0d", where,
                     record.timestamp, accepted));
    end
    if (record.channel != point.channel || record.round != point.round)
      fail($sformatf("%s: record names channel %0d round %0d", where, record.channel,
                     record.round));
    if (record.shot != expected_shot)
      fail($sformatf("%s: shot tag %0d", where, record.shot));
    expected_shot++;

    // field consistency
    if (record.hard != (record.llr < 0))
      fail($sformatf("%s: hard %0d with LLR %0d", where, record.hard, record.llr));
    if (record.llr == -8'sd128) fail($sformatf("%s: LLR -128", where));
    if (record.erasure && (record.llr != 0 || record.hard || record.leak))
      fail($sformatf("%s: erased record with LLR %0d hard %0d leak %0d", where, record.llr,
                     record.hard, record.leak));
    if (record.status > ZqStExtra) fail($sformatf("%s: status %0d", where, record.status));
    // a LATE or OUT_OF_RANGE record may be swap-late, which the model decides
    if (record.status == ZqStUnmapped ? !record.erasure :
        record.erasure && record.status != ZqStLate && record.status != ZqStOutOfRange)
      fail($sformatf("%s: erasure %0d with status %0d", where, record.erasure, record.status));

    // reference model
    zqm_dut_erasure(int'(record.erasure));
    model_errors = zqm_point(accepted, data, int'(record.status), int'(record.bank), status, llr,
                             hard, leak, erasure, qubit, shot, bank_mask, ambiguous);
    if (model_errors != 0) $display("[%0d] model: %s (%s)", cycle, zqm_last_error(), where);
    if (int'(record.status) != status)
      fail($sformatf("%s: status %0d, model %0d", where, record.status, status));
    else if (!bank_mask[record.bank])
      fail($sformatf("%s: bank %0d, model allows mask %0d", where, record.bank, bank_mask));
    else if (int'(record.llr) != llr || int'(record.hard) != hard || int'(record.leak) != leak ||
             int'(record.erasure) != erasure || int'(record.qubit) != qubit || record.shot != shot)
      fail($sformatf({"%s: llr %0d hard %0d leak %0d erasure %0d qubit %0d shot %0d, ",
                      "model %0d %0d %0d %0d %0d %0d"}, where, record.llr, record.hard,
                     record.leak, record.erasure, record.qubit, record.shot, llr, hard, leak,
                     erasure, qubit, shot));

    // one bank per round
    // Every record that joins a round while it is open (NORMAL or EXTRA) must
    // take the bank of the round's first such record. The entry is dropped
    // when the round leaves the block, so a round number used again after a
    // wrap starts afresh.
    if (record.status == ZqStNormal || record.status == ZqStExtra) begin
      if (!bank_of_round.exists(int'(record.round))) bank_of_round[int'(record.round)] = record.bank;
      else if (bank_of_round[int'(record.round)] != int'(record.bank))
        fail($sformatf({"BANK MIX: %s: status %0d on bank %0d, earlier records of round %0d ",
                        "on bank %0d"}, where, record.status, record.bank, record.round,
                       bank_of_round[int'(record.round)]));
    end
    note_resync(record);
    if (record.status == ZqStNormal) note_measurement(record, point);

    // tallies and hooks
    status_tally[record.status]++;
    if (record.leak) leak_tally++;
    if (accuracy_on && !record.erasure) check_accuracy(record, point);
    if (keep_fb_log) fb_log.push_back('{record: record, accepted: accepted, point: point});
    stats_on_record(record, point);
  endfunction

  function automatic void check_accuracy(input zq_feedback_t record, input zq_point_t point);
    int unsigned words[12];
    for (int w = 0; w < 12; w++)
      words[w] = zqm_read_param(int'(record.bank), int'(point.channel), w / 4, w % 4);
    if (zqm_accuracy_check(words, int'(point.i), int'(point.q), int'(record.llr)) != 0)
      fail($sformatf("accuracy: channel %0d I %0d Q %0d LLR %0d, double model %f", point.channel,
                     point.i, point.q, record.llr, zqm_llr_double(words, int'(point.i),
                                                                 int'(point.q))));
    if (dump_on)
      void'(zqm_dump_shot(int'(point.channel), words, int'(point.i), int'(point.q),
                          int'(record.llr), int'(record.hard)));
  endfunction

  // The pairing rule of the IQ build, applied to the statuses in tagging order.
  function automatic void note_resync(input zq_feedback_t record);
    if (record.status == ZqStUnmapped) return;
    if (record.status != ZqStOutOfRange) begin
      far_pending = 0;
    end else if (far_pending && 16'(record.round - far_round) <= 16'd1) begin
      resync_generation++;
      far_pending = 0;
    end else begin
      far_pending = 1;
      far_round = record.round;
    end
  endfunction

  // Each NORMAL record is kept as its measurement entry, for the frame check.
  // A NORMAL record accepted after a resynchronisation belongs to a round that
  // opened after it, so records of an earlier generation under the same round
  // number are of a round that has left or was abandoned, and are dropped.
  function automatic void note_measurement(input zq_feedback_t record, input zq_point_t point);
    int position;
    tb_round_recs recs;
    position = position_of(int'(point.channel));
    if (round_recs.exists(int'(record.round)) &&
        round_recs[int'(record.round)].generation != resync_generation)
      round_recs.delete(int'(record.round));
    if (!round_recs.exists(int'(record.round))) begin
      recs = new();
      recs.generation = resync_generation;
      round_recs[int'(record.round)] = recs;
    end
    recs = round_recs[int'(record.round)];
    if (recs.entry.exists(position))
      fail($sformatf("round %0d: two NORMAL records at position %0d", record.round, position));
    recs.entry[position] = 16'(zqm_measurement_entry(int'(record.llr), int'(record.leak),
                                                     int'(record.leak)));
  endfunction

  // DETECTOR FRAMES
  function automatic void on_beat(input logic [63:0] tdata, input bit tlast);
    zq_header_t header;
    int first_place;
    int entry_index;
    logic [15:0] entry;
    if (zqm_beat(tdata, int'(tlast)) != 0)
      $display("[%0d] model: %s (beat %0d of frame %0d)", cycle, zqm_last_error(), frame_beat,
               frames.size());

    if (frame_beat == 0) begin
      header = tdata[31:0];
      cur_frame = new();
      cur_frame.kind = int'(header.kind);
      cur_frame.count = int'(header.count);
      cur_frame.round = header.round;
      if (header.reserved != 0) fail($sformatf("frame header 0x%08h: reserved bits set", header));
      case (header.kind)
        ZqFrameGap: begin
          cur_frame.last = tdata[47:32];
          gap_rounds = int'(tdata[63:48]);
          cur_frame.rounds = gap_rounds;
          frame_beats = 1;
          if (header.count != 0 || gap_rounds == 0)
            fail($sformatf("gap frame 0x%016h: entry count set or no round counted", tdata));
        end
        ZqFrameDetector, ZqFrameFinal: begin
          frame_beats = (int'(header.count) + 2 + 3) / 4;
          if (header.kind == ZqFrameDetector && int'(header.count) != check_count)
            fail($sformatf("detector frame %0d: %0d entries, %0d checks", header.round,
                           header.count, check_count));
          if (header.kind == ZqFrameFinal && int'(header.count) != check_count + data_count)
            fail($sformatf("final frame %0d: %0d entries, %0d checks and %0d data", header.round,
                           header.count, check_count, data_count));
        end
        default: begin
          fail($sformatf("frame header 0x%08h: kind 3", header));
          frame_beats = 1;
        end
      endcase
    end

    if (cur_frame.kind != ZqFrameGap) begin
      first_place = (frame_beat == 0) ? 2 : 0;
      for (int place = first_place; place < 4; place++) begin
        entry_index = (frame_beat == 0) ? place - 2 : 4 * frame_beat - 2 + place;
        entry = tdata[16*place+:16];
        if (entry_index < cur_frame.count) cur_frame.entries.push_back(entry);
        else if (entry != 0)
          fail($sformatf("frame %0d: unused entry place %0d is 0x%04h", cur_frame.round,
                         entry_index, entry));
      end
    end

    if (tlast != (frame_beat == frame_beats - 1))
      fail($sformatf("frame %0d: tlast %0d on beat %0d of %0d", cur_frame.round, tlast,
                     frame_beat, frame_beats));
    if (tlast || frame_beat >= frame_beats - 1) begin
      cur_frame.end_cycle = cycle;
      end_frame(cur_frame);
      frame_beat = 0;
    end else begin
      frame_beat++;
    end
  endfunction

  function automatic void end_frame(input tb_frame frame);
    int span;
    frames.push_back(frame);
    if (round_diff(frame.round, next_round) != 0)
      fail($sformatf("frame kind %0d names round %0d, expected round %0d", frame.kind, frame.round,
                     next_round));
    if (frame.kind == ZqFrameGap) begin
      // the count saturates at 65535, short of the rounds of a longer range
      span = gap_rounds < 1 ? 1 : gap_rounds;
      if (span < 65535 && frame.last != frame.round + 16'(span - 1))
        fail($sformatf("gap frame %0d to %0d counts %0d rounds", frame.round, frame.last, span));
      tally_gap(span);
      next_round = frame.last + 16'd1;
      forget_rounds(frame.round, frame.last, span);
      erase_prev();
    end else if (frame.kind == ZqFrameDetector || frame.kind == ZqFrameFinal) begin
      frame_tally++;
      check_entries(frame);
      next_round = frame.round + 16'd1;
    end
    if (frames_before_restart > 0 && --frames_before_restart == 0) begin
      next_round = cfg_round_start;
      erase_prev();
    end
  endfunction

  function automatic void erase_prev();
    for (int i = 0; i < Channels; i++) begin
      prev_value[i] = 0;
      prev_erased[i] = 1;
    end
  endfunction

  // A range of 2^15 rounds or more covers every round number still held, apart from the rounds
  // opened after it. Records of a later generation than the newest frame's are kept, because
  // they can be of a round opened after a resynchronisation under a number that the range also
  // names. Those of an abandoned round give way to the next round of the same number.
  function automatic void forget_rounds(input logic [15:0] first, input logic [15:0] last,
                                        input int span);
    int keys[$];
    int ahead;
    foreach (round_recs[key]) keys.push_back(key);
    foreach (bank_of_round[key]) keys.push_back(key);
    foreach (keys[k]) begin
      if (round_recs.exists(keys[k]) && round_recs[keys[k]].generation > frame_generation)
        continue;
      ahead = round_diff(16'(keys[k]), last);
      if (span >= 32768 ? !(ahead > 0 && ahead <= 64) :
          round_diff(16'(keys[k]), first) >= 0 && round_diff(16'(keys[k]), first) < span) begin
        round_recs.delete(keys[k]);
        bank_of_round.delete(keys[k]);
      end
    end
  endfunction

  // Entries follow from the NORMAL feedback records of the round and the
  // model's unit functions, independently of the model's round buffer.
  function automatic void check_entries(input tb_frame frame);
    tb_round_recs recs;
    int expected;
    int measurement;
    if (round_recs.exists(int'(frame.round))) begin
      recs = round_recs[int'(frame.round)];
      if (recs.generation > frame_generation) frame_generation = recs.generation;
    end else begin
      recs = new();
    end
    if (frame.entries.size() != frame.count) return;
    for (int i = 0; i < frame.count; i++) begin
      measurement = recs.entry.exists(i) ? int'(recs.entry[i]) : 32'h100;  // timeout erasure
      if (i < check_count) begin
        expected = zqm_detector_entry(int'($signed(measurement[7:0])), measurement[8],
                                      measurement[9], prev_value[i], int'(prev_erased[i]));
        prev_value[i] = int'($signed(measurement[7:0]));
        prev_erased[i] = measurement[8];
      end else begin
        expected = measurement;
      end
      if (int'(frame.entries[i]) != expected)
        fail($sformatf("frame %0d entry %0d: 0x%04h, expected 0x%04h", frame.round, i,
                       frame.entries[i], expected));
    end
    foreach (recs.entry[position])
      if (position >= frame.count)
        fail($sformatf("frame %0d: record at position %0d outside the frame", frame.round,
                       position));
    if (frame.kind == ZqFrameFinal) erase_prev();
    round_recs.delete(int'(frame.round));
    bank_of_round.delete(int'(frame.round));
  endfunction

  // DEPTH RULE
  // The model checks every dropped and emitted round against the DEPTH rule
  // from the cycles of the output handshakes and the points it has been given:
  // every point accepted before the oldest one still waiting for its record.
  function automatic void note_output_cycle();
    longint unsigned seen;
    seen = (u_source.acc_cycle.size() != 0) ? u_source.acc_cycle[0] : cycle;
    zqm_out_cycle(cycle, int'(det_req.tvalid), (seen != 0) ? seen - 1 : 0);
  endfunction

  // CYCLE MONITOR
  logic reset_held = 1'b0;  // low in the first cycle of the first reset too
  always @(posedge clk) reset_held <= !rst_n;

  always @(posedge clk) begin
    total_cycles++;
    if (total_cycles > max_cycles) begin
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, total_cycles);
    end
    if (rst_n) begin
      if (fb.valid) on_feedback(fb);
      note_output_cycle();
      if (det_req.tvalid && det_rsp.tready) begin
        zqm_cycle(cycle);
        on_beat(det_req.tdata, det_req.tlast);
      end
      if (point_req.tvalid && point_rsp.tready && !may_accept)
        fail("point accepted while the block is not enabled");
      if (must_accept && !point_rsp.tready) fail("tready low while the block is enabled");
    end
  end

  a_fb_quiet_in_reset : assert property (@(posedge clk) !rst_n && reset_held |-> !fb.valid)
  else fail("feedback record in reset");
  a_fb_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(fb.valid) && (!fb.valid || !$isunknown(fb)))
  else fail("unknown feedback record");

  // FIRMWARE, CONFIGURATION AND END OF TEST
  `include "tb_counter_timing.svh"
  `include "tb_env.svh"

  // TESTS
  `include "tb_tests.svh"
  `include "tb_tests_directed.svh"
  `include "tb_tests_control.svh"
  `include "tb_tests_meet.svh"
  `include "tb_tests_depth.svh"
  `include "tb_tests_handover.svh"
  `include "tb_tests_stats.svh"
  `include "tb_tests_queue_full.svh"
  `include "tb_tests_wide.svh"
  `include "tb_tests_drain.svh"
  `include "tb_tests_counters.svh"
  `include "tb_tests_resync.svh"

  initial begin
    longint unsigned limit;
    // The reset falls at time 0 rather than starting low, so that the
    // asynchronous resets see an edge. Without one, Verilator keeps the flops
    // at their random start values up to the first clock edge, where the
    // assertions already sample them.
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME given");
    if ($value$plusargs("max_cycles=%d", limit)) max_cycles = limit;
    zqm_set_verbose(1);
    $display("test %s", test_name);
    run_test(test_name);
    stats_end_check();
    report();
    $finish;
  end

endmodule
