  // TIMEOUT AGAINST THE LAST ENTRY OF A ROUND
  typedef struct {
    logic [15:0] round;
    bit final_round;
    int channel;
    int offset;
    longint unsigned opened;
    longint unsigned arrived;
    zq_status_e status;
  } meet_trial_t;

  meet_trial_t meet_trials[$];

  // Waits for the point numbered count (from 1) to be accepted and returns
  // its acceptance cycle. Polled on every falling edge, so the newest
  // logged point is the one counted.
  task automatic wait_accepted(input longint unsigned count, output longint unsigned accepted);
    int unsigned waited = 0;
    while (u_source.accepted < count) begin
      @(negedge clk);
      if (++waited > 10000) begin
        fail($sformatf("point %0d not accepted", count));
        accepted = 0;
        return;
      end
    end
    accepted = u_source.acc_cycle[$];
  endtask

  // A point pushed at a falling edge is driven at the next rising edge and
  // accepted at the one after, which logs the cycle count after the push.
  task automatic push_at(input logic [63:0] point, input longint unsigned target,
                         output longint unsigned accepted);
    longint unsigned count;
    while (longint'(cycle) < longint'(target) - 1) @(negedge clk);
    if (longint'(cycle) != longint'(target) - 1)
      fail($sformatf("point for cycle %0d pushed late at cycle %0d", target, cycle));
    count = u_source.accepted + 1;
    u_source.push(point);
    wait_accepted(count, accepted);
  endtask

  // One round with every expected channel but one sent at one point per
  // clock, and the held channel accepted offset cycles after the opening.
  // A paired trial opens the round below it with the same entry and leaves
  // that one a channel short as well, so two timers run out together.
  task automatic timeout_trial(input logic [15:0] round, input bit final_round, input int offset,
                               input bit paired);
    logic [63:0] points[$];
    logic [63:0] below[$];
    logic [63:0] held;
    meet_trial_t trial;
    longint unsigned count;
    longint unsigned last_early;
    logic [31:0] timeouts_before, late_before, timeouts_after, late_after;
    int pick;
    int other_timeouts;
    bit found = 0;

    reg_read(ZqRegCounterBase + 4 * ZqCntTimeout, timeouts_before);
    reg_read(ZqRegCounterBase + 4 * ZqCntLate, late_before);
    round_points(round, final_round, points);
    pick = $urandom_range(points.size() - 1, 0);
    held = points[pick];
    points.delete(pick);
    other_timeouts = 0;
    if (paired) begin
      round_points(round - 16'd1, 1'b0, below);
      below.delete($urandom_range(below.size() - 1, 0));
      foreach (below[k]) points.push_back(below[k]);
      other_timeouts = 1;
    end

    @(negedge clk);
    count = u_source.accepted + 1;
    foreach (points[k]) u_source.push(points[k]);
    wait_accepted(count, trial.opened);
    wait_accepted(count + points.size() - 1, last_early);
    if (last_early - trial.opened != points.size() - 1)
      fail($sformatf("round %0d: early points spread over %0d cycles", round,
                     last_early - trial.opened + 1));
    push_at(held, trial.opened + offset, trial.arrived);

    trial.round = round;
    trial.final_round = final_round;
    trial.channel = int'(held[39:32]);
    trial.offset = int'(trial.arrived - trial.opened);
    if (trial.offset != offset)
      fail($sformatf("round %0d: held point at offset %0d, planned %0d", round, trial.offset,
                     offset));

    // every record out and the round handed over
    wait_cycles(cfg_timeout + 24 + 200 - trial.offset);
    foreach (fb_log[n])
      if ((fb_log[n].record.round == round || (paired && fb_log[n].record.round == round - 16'd1))
          && fb_log[n].accepted >= trial.opened && fb_log[n].accepted < trial.arrived)
        if (fb_log[n].record.status != ZqStNormal)
          fail($sformatf("round %0d channel %0d: early point has status %0d", round,
                         fb_log[n].point.channel, fb_log[n].record.status));
    foreach (fb_log[n])
      if (fb_log[n].accepted == trial.arrived) begin
        trial.status = fb_log[n].record.status;
        found = 1;
      end
    if (!found) begin
      fail($sformatf("round %0d: no record for the held point", round));
      return;
    end

    // the outcome and its counters
    reg_read(ZqRegCounterBase + 4 * ZqCntTimeout, timeouts_after);
    reg_read(ZqRegCounterBase + 4 * ZqCntLate, late_after);
    case (trial.status)
      ZqStNormal: begin
        if (trial.offset > int'(cfg_timeout) + 24)
          fail($sformatf("round %0d: NORMAL at %0d cycles, over TIMEOUT + 24", round,
                         trial.offset));
        if (timeouts_after != timeouts_before + other_timeouts || late_after != late_before)
          fail($sformatf("round %0d completed: CNT_TIMEOUT %0d to %0d, CNT_LATE %0d to %0d", round,
                         timeouts_before, timeouts_after, late_before, late_after));
      end
      ZqStLate: begin
        if (trial.offset < int'(cfg_timeout))
          fail($sformatf("round %0d: LATE at %0d cycles, under TIMEOUT", round, trial.offset));
        if (timeouts_after != timeouts_before + other_timeouts + 1 ||
            late_after != late_before + 1)
          fail($sformatf("round %0d timed out: CNT_TIMEOUT %0d to %0d, CNT_LATE %0d to %0d",
                         round, timeouts_before, timeouts_after, late_before, late_after));
      end
      default: fail($sformatf("round %0d: held point has status %0d", round, trial.status));
    endcase
    meet_trials.push_back(trial);
  endtask

  // Measurement entry of a NORMAL record, or of a timeout erasure.
  function automatic int measurement_of(input logic [15:0] round, input int channel);
    foreach (fb_log[n])
      if (fb_log[n].record.round == round && int'(fb_log[n].point.channel) == channel &&
          fb_log[n].record.status == ZqStNormal)
        return zqm_measurement_entry(int'(fb_log[n].record.llr), int'(fb_log[n].record.leak),
                                     int'(fb_log[n].record.leak));
    return 32'h100;
  endfunction

  // The frame must agree with the outcome: a NORMAL record's measurement is
  // in it, a LATE record's place holds a timeout erasure.
  function automatic void check_trial_frame(input meet_trial_t trial, input logic [15:0] first);
    tb_frame frame;
    tb_frame previous;
    zq_map_entry_t entry;
    int position, cur, prev, expected;
    frame = frame_of(trial.round);
    if (frame == null) begin
      fail($sformatf("no frame for round %0d", trial.round));
      return;
    end
    if (frame.kind != (trial.final_round ? ZqFrameFinal : ZqFrameDetector)) begin
      fail($sformatf("round %0d: frame kind %0d", trial.round, frame.kind));
      return;
    end
    entry = map_word[trial.channel];
    position = position_of(trial.channel);
    cur = measurement_of(trial.round, trial.channel);
    if ((trial.status == ZqStLate) != (cur == 32'h100))
      fail($sformatf("round %0d: status %0d with measurement 0x%04h", trial.round, trial.status,
                     cur));
    if (entry.role == ZqRoleData) begin
      expected = cur;
    end else begin
      previous = (trial.round == first) ? null : frame_of(trial.round - 16'd1);
      if (previous == null || previous.kind == ZqFrameFinal) prev = 32'h100;
      else prev = measurement_of(trial.round - 16'd1, trial.channel);
      expected = zqm_detector_entry(int'($signed(cur[7:0])), cur[8], cur[9],
                                    int'($signed(prev[7:0])), prev[8]);
    end
    if (int'(frame.entries[position]) != expected)
      fail($sformatf("round %0d entry %0d: 0x%04h, status %0d gives 0x%04h", trial.round,
                     position, frame.entries[position], trial.status, expected));
    if (trial.status == ZqStLate && frame.end_cycle <= trial.opened + cfg_timeout)
      fail($sformatf("round %0d: frame left at cycle %0d, before its timer at %0d", trial.round,
                     frame.end_cycle, trial.opened + cfg_timeout));
    if (trial.status == ZqStNormal && frame.end_cycle <= trial.arrived)
      fail($sformatf("round %0d: frame left at cycle %0d, before its last point", trial.round,
                     frame.end_cycle));
  endfunction

  // Arrival offsets run from a few cycles before TIMEOUT to a few after
  // TIMEOUT + 24: with the decoder always ready, with tready bubbles, and in
  // pairs of rounds opened together.
  task automatic timeout_sweep(input int checks, input int data, input int unsigned timeout);
    logic [15:0] start;
    logic [15:0] round;
    int first_offset;
    int normal = 0, late = 0, last_normal = -1, first_late = -1;

    reset_block();
    start = 16'($urandom);
    bring_up(checks, data, timeout, 16, start, 64'($urandom), 2, 0.0);
    keep_fb_log = 1;
    u_source.gap_percent = 0;
    meet_trials.delete();
    first_offset = int'(timeout) - 4;
    if (first_offset < 2 * (checks + data)) first_offset = 2 * (checks + data);
    round = start;
    for (int pass = 0; pass < 3; pass++) begin
      if (pass == 1) begin
        u_sink.ready_percent = 40;
        u_sink.set_mode(SinkRandom);
      end else begin
        u_sink.set_mode(SinkAlways);
      end
      for (int offset = first_offset; offset <= int'(timeout) + 28; offset++) begin
        if (pass == 2) round++;
        timeout_trial(round, data != 0 && $urandom_range(2, 0) == 0, offset, pass == 2);
        round++;
      end
    end
    finish_run();

    foreach (meet_trials[t]) begin
      check_trial_frame(meet_trials[t], start);
      if (meet_trials[t].status == ZqStNormal) begin
        normal++;
        if (meet_trials[t].offset > last_normal) last_normal = meet_trials[t].offset;
      end else if (meet_trials[t].status == ZqStLate) begin
        late++;
        if (first_late < 0 || meet_trials[t].offset < first_late)
          first_late = meet_trials[t].offset;
      end
    end
    $display("timeout %0d: %0d trials, %0d completed, %0d timed out", timeout,
             meet_trials.size(), normal, late);
    $display("timeout %0d: last NORMAL at %0d cycles, first LATE at %0d", timeout, last_normal,
             first_late);
    if (gap_frame_tally != 0) fail($sformatf("%0d gap frames", gap_frame_tally));
    expect_activity(meet_trials.size() * checks, meet_trials.size());
    if (frame_tally != meet_trials.size() + (meet_trials.size() / 3))
      fail($sformatf("%0d frames for %0d trials", frame_tally, meet_trials.size()));
  endtask

  task automatic test_timeout_entry();
    timeout_sweep(6, 2, $urandom_range(600, 100));
    timeout_sweep(2, 0, 8);
  endtask
