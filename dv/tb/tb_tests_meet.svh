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
        // the timer has expired by TIMEOUT + 24, so an entry then finds the round closed
        if (trial.offset >= int'(cfg_timeout) + 24)
          fail($sformatf("round %0d: NORMAL at %0d cycles, TIMEOUT + 24 or later", round,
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

  // SWAP BESIDE RECORDS THAT READ NO BANK
  // Every record has read its parameters by the time it reaches the feedback
  // port, at most 24 cycles after its acceptance in the IQ build.
  localparam int unsigned SwapSettle = 24;

  typedef struct {
    longint unsigned issued;
    longint unsigned answered;
    bit pending;
  } swap_poll_t;

  // The rounds from start are completed and handed over before the stream,
  // which runs at one point per clock with a swap requested ten points in.
  // Its first late_points are LATE records, which may hold the swap while
  // they pass. The UNMAPPED rest must not.
  task automatic swap_beside_stream(input string name, input logic [15:0] start,
                                    input int rounds, ref logic [63:0] stream[$],
                                    input int late_points);
    logic [63:0] points[$];
    logic [15:0] r_swap;
    logic [1:0] resp;
    logic [31:0] status;
    logic [31:0] swaps;
    longint unsigned count;
    longint unsigned accepted;
    longint unsigned write_accept, write_response;
    longint unsigned hold_end, last_late, done_at;
    swap_poll_t polls[$];
    swap_poll_t poll;
    bit running, seen_new, reported;
    int old_bank, new_bank;
    int unmapped_after, late_pending, new_rounds;
    int unmapped_sent;
    zq_point_t sent;

    fb_log.delete();
    load_generated(64'($urandom), 2, 0.0);
    send_rounds(start, rounds);
    u_source.wait_idle();
    wait_cycles(100);
    reg_expect(ZqRegWindow, 32'(start + 16'(rounds)), 32'hffff);

    // stream and request
    unmapped_sent = 0;
    foreach (stream[k]) begin
      sent = zq_point_t'(stream[k]);
      if (sent.channel >= Channels || !map_word[sent.channel][31]) unmapped_sent++;
    end
    old_bank = swap_bank;
    count = u_source.accepted;
    foreach (stream[k]) u_source.push(stream[k]);
    wait_accepted(count + 10, accepted);
    u_axil.max_delay = 0;
    request_swap(resp, r_swap);
    write_accept = u_axil.accept_cycle;
    write_response = u_axil.response_cycle;
    new_bank = swap_bank;
    if (resp != ZqRespOkay) fail($sformatf("%s: swap refused", name));
    if (r_swap != start + 16'(rounds))
      fail($sformatf("%s: R_SWAP %0d, expected %0d", name, r_swap, start + 16'(rounds)));

    // poll until the swap completes
    do begin
      poll.issued = cycle;
      read_status(status);
      poll.answered = cycle;
      poll.pending = status[2];
      polls.push_back(poll);
    end while (status[2] && cycle - write_response < 20000);
    running = u_source.busy();
    done_at = cycle;
    if (status[2]) fail($sformatf("%s: swap still pending %0d cycles after the request", name,
                                  cycle - write_response));
    else if (int'(status[3]) != new_bank)
      fail($sformatf("%s: bank %0d active after the swap, expected %0d", name, status[3],
                     new_bank));
    reg_read(ZqRegCounterBase + 4 * ZqCntSwaps, swaps);
    if (longint'(swaps) != longint'(swap_tally))
      fail($sformatf("%s: CNT_SWAPS %0d after the swap, %0d requests accepted", name, swaps,
                     swap_tally));
    u_axil.max_delay = 3;

    // the next rounds, behind the rest of the stream
    round_points(start + 16'(rounds), 1'b0, points);
    for (int k = 1; k < 8; k++) round_points(start + 16'(rounds + k), 1'b0, points);
    push_points(points);
    u_source.wait_idle();
    wait_cycles(2 * SwapSettle);

    // end of the hold: the write response or the last LATE record
    last_late = 0;
    foreach (fb_log[n])
      if (fb_log[n].record.status == ZqStLate && fb_log[n].accepted > last_late)
        last_late = fb_log[n].accepted;
    hold_end = write_response;
    if (late_points > 0) begin
      if (last_late <= write_response)
        fail($sformatf("%s: the LATE records ended at cycle %0d, before the write response at %0d",
                       name, last_late, write_response));
      if (last_late > hold_end) hold_end = last_late;
    end
    if (!running)
      fail($sformatf("%s: the stream ended before the swap completed", name));

    late_pending = 0;
    reported = 0;
    foreach (polls[p]) begin
      if (polls[p].pending && polls[p].issued <= last_late) late_pending++;
      if (polls[p].pending && polls[p].issued >= hold_end + SwapSettle && !reported) begin
        fail($sformatf("%s: SWAP_PENDING read at cycle %0d, %0d cycles after the hold ended",
                       name, polls[p].answered, polls[p].issued - hold_end));
        reported = 1;
      end
    end
    if (!status[2])
      $display("%s", $sformatf({"%s: swap seen done %0d cycles after the write response and ",
                                "%0d after the hold, %0d STATUS reads, %0d pending beside LATE ",
                                "records"}, name, done_at - write_response,
                               longint'(done_at) - longint'(hold_end),
                               polls.size(), late_pending));

    // banks by round and by time
    seen_new = 0;
    unmapped_after = 0;
    new_rounds = 0;
    foreach (fb_log[n]) begin
      if (fb_log[n].accepted > done_at) begin
        if (int'(fb_log[n].record.bank) != new_bank)
          fail($sformatf("%s: round %0d status %0d accepted at cycle %0d after the swap, bank %0d",
                         name, fb_log[n].record.round, fb_log[n].record.status,
                         fb_log[n].accepted, fb_log[n].record.bank));
        if (fb_log[n].record.status == ZqStUnmapped) unmapped_after++;
      end
      if (fb_log[n].record.status == ZqStUnmapped) continue;
      if (round_diff(fb_log[n].record.round, r_swap) >= 0) begin
        if (int'(fb_log[n].record.bank) != new_bank)
          fail($sformatf("%s: round %0d on bank %0d, R_swap %0d gives %0d", name,
                         fb_log[n].record.round, fb_log[n].record.bank, r_swap, new_bank));
        if (fb_log[n].record.status == ZqStNormal) new_rounds++;
      end else if (fb_log[n].accepted <= write_accept) begin
        if (int'(fb_log[n].record.bank) != old_bank)
          fail($sformatf("%s: round %0d accepted before the request on bank %0d", name,
                         fb_log[n].record.round, fb_log[n].record.bank));
      end else if (int'(fb_log[n].record.bank) == new_bank) begin
        seen_new = 1;
      end else if (seen_new) begin
        fail($sformatf("%s: round %0d back on the old bank at cycle %0d", name,
                       fb_log[n].record.round, fb_log[n].accepted));
      end
    end
    if ((unmapped_sent > 0 && unmapped_after == 0) || new_rounds != 8)
      fail($sformatf("%s: %0d UNMAPPED records after the swap, %0d NORMAL from R_swap on",
                     name, unmapped_after, new_rounds));
  endtask

  // Points on disabled channels, every one UNMAPPED.
  function automatic void unmapped_points(input int count, input logic [15:0] rounds[$],
                                          ref logic [63:0] points[$]);
    int channel;
    for (int k = 0; k < count; k++) begin
      channel = unmapped_channel();
      points.push_back(make_point(channel, rounds[$urandom_range(rounds.size() - 1, 0)],
                                  1'($urandom), $urandom_range(65535, 0) - 32768,
                                  $urandom_range(65535, 0) - 32768, $urandom_range(3, 0)));
    end
  endfunction

  task automatic test_swap_unmapped();
    logic [31:0] word;
    logic [63:0] stream[$];
    logic [15:0] rounds[$];
    logic [15:0] start;

    // one check on channel 0, channel 1 disabled with check index 0 in its word
    reset_block();
    reg_expect(ZqRegId, ZqIdValue);
    write_map(0, map_entry(ZqRoleCheck, 0, $urandom_range(255, 0)));
    word = map_entry(ZqRoleCheck, 0, $urandom_range(255, 0));
    word[31] = 1'b0;
    write_map(1, word);
    set_static(1000, 16, 16'd0);
    load_generated(64'($urandom), 2, 0.0);
    swap_now();
    restart_enable();
    keep_fb_log = 1;
    u_source.gap_percent = 0;

    // channel 1 sends round 0 on every clock behind the handover of round 0
    for (int k = 0; k < 1500; k++)
      stream.push_back(make_point(1, 16'd0, 1'b0, $urandom_range(65535, 0) - 32768,
                                  $urandom_range(65535, 0) - 32768, 3));
    swap_beside_stream("channel 1", 16'd0, 1, stream, 0);
    stream.delete();
    drain();

    // Disabled channels over the wrap, on rounds that the rule puts on the old
    // bank, so that every record would hold the swap if it counted.
    start = 16'hfffe;
    set_static(1000, 16, start);
    restart_enable();
    rounds = '{start, start + 16'd1, start + 16'd2, start - 16'd100, start - 16'd20000,
               start + 16'h8003};
    unmapped_points(1500, rounds, stream);
    swap_beside_stream("disabled channels", start, 3, stream, 0);
    stream.delete();
    drain();

    // LATE records of the last round first, then channel 1
    start = 16'($urandom);
    set_static(1000, 16, start);
    restart_enable();
    for (int k = 0; k < 200; k++) stream.push_back(shot_point(0, start, 1'b0));
    for (int k = 0; k < 1500; k++)
      stream.push_back(make_point(1, start, 1'b0, $urandom_range(65535, 0) - 32768,
                                  $urandom_range(65535, 0) - 32768, 3));
    swap_beside_stream("LATE then channel 1", start, 1, stream, 200);
    stream.delete();

    finish_run();
    if (swap_tally != 4) fail($sformatf("%0d swaps", swap_tally));
    if (gap_frame_tally != 0) fail($sformatf("%0d gap frames", gap_frame_tally));
    expect_activity(3 * 1500 + 200 + 3 * 8 + 5, 3 * 8 + 5);
  endtask

  // SWAP UNDER A FLOOD OF LATE RECORDS
  // Every round below R_swap has been handed over before the request, so the
  // round condition holds from the request on. LATE records of such a round
  // then take the new bank and must not hold the swap: the model fails every
  // STATUS poll that shows it pending once X + 1 has passed.
  task automatic test_swap_late_flood();
    logic [31:0] word;
    logic [63:0] stream[$];
    logic [15:0] start;

    reset_block();
    write_map(0, map_entry(ZqRoleCheck, 0, $urandom_range(255, 0)));
    word = map_entry(ZqRoleCheck, 0, $urandom_range(255, 0));
    word[31] = 1'b0;
    write_map(1, word);
    start = 16'($urandom);
    set_static(1000, 16, start);
    load_generated(64'($urandom), 2, 0.0);
    swap_now();
    restart_enable();
    keep_fb_log = 1;
    u_source.gap_percent = 0;

    // LATE records of the last round on every clock
    for (int k = 0; k < 1500; k++) stream.push_back(shot_point(0, start, 1'b0));
    swap_beside_stream("LATE on every clock", start, 1, stream, 1500);
    stream.delete();
    drain();

    // LATE records on every second clock, UNMAPPED ones between them
    start = 16'($urandom);
    set_static(1000, 16, start);
    restart_enable();
    for (int k = 0; k < 750; k++) begin
      stream.push_back(shot_point(0, start + 16'(k % 2), 1'b0));
      stream.push_back(make_point(1, start + 16'd2, 1'b0, $urandom_range(65535, 0) - 32768,
                                  $urandom_range(65535, 0) - 32768, 3));
    end
    swap_beside_stream("LATE on every second clock", start, 2, stream, 750);
    stream.delete();
    drain();

    // no round opened since the restart: R_swap is the window base
    start = 16'($urandom);
    set_static(1000, 16, start);
    restart_enable();
    for (int k = 0; k < 1500; k++)
      stream.push_back(shot_point(0, start - 16'($urandom_range(40, 1)), 1'b0));
    swap_beside_stream("LATE with no round opened", start, 0, stream, 1500);
    stream.delete();

    finish_run();
    if (swap_tally != 4) fail($sformatf("%0d swaps", swap_tally));
    if (gap_frame_tally != 0) fail($sformatf("%0d gap frames", gap_frame_tally));
  endtask
