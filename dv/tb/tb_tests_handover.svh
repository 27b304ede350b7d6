  // HANDOVER EDGE
  // specification, Handover and waiting: a round closed in cycle c is handed
  // over in cycle max(c + 5, p + 1), and an entry accepted in cycle t meets the
  // window base of cycle t + 3, so it finds a round with a handover up to t + 3
  // below the base (LATE) and a closed round still held above it (DUPLICATE for
  // a channel that arrived). A resynchronisation whose second entry is accepted
  // in cycle e keeps the rounds handed over by e + 4 and abandons the others.
  // Points follow each other on every clock, so each entry lands at a known
  // cycle; the statuses and frames are checked here from these rules and by the
  // model.
  typedef struct {
    int close_channel;       // the entry that closes the rounds
    logic [15:0] close_round;
    int probe_channel;       // the entry that meets the base
    logic [15:0] probe_round;
    int chain;               // the probed round's place among rounds closed together
  } edge_probe_t;

  typedef struct {
    logic [15:0] first;      // first of the 16 rounds force-closed together
    logic [15:0] forcing;    // the round of the forcing entry
    logic [15:0] far;        // the round of the two out-of-range entries
  } edge_resync_t;

  edge_probe_t edge_probes[$];
  edge_resync_t edge_resyncs[$];

  // acceptance cycle of the n-th record (0 first) with this channel and round
  function automatic longint edge_accepted(input int channel, input logic [15:0] round,
                                           input int n, output int status);
    int seen = 0;
    foreach (fb_log[k])
      if (int'(fb_log[k].point.channel) == channel && fb_log[k].point.round == round) begin
        if (seen == n) begin
          status = int'(fb_log[k].record.status);
          return longint'(fb_log[k].accepted);
        end
        seen++;
      end
    status = -1;
    return -1;
  endfunction

  function automatic logic [63:0] edge_filler(input int channel);
    return make_point(channel, 16'($urandom), 1'b0, 0, 0);
  endfunction

  task automatic test_handover_edge();
    logic [15:0] start;
    logic [15:0] round;
    int a, b, filler;
    int status, expected, close_status;
    longint closed_at, probe_at, resync_at;
    int lead, handed, probes_late = 0, probes_dup = 0;
    int chains[4] = '{0, 1, 5, 15};
    tb_frame gap;

    reset_block();
    start = 16'($urandom);
    bring_up(2, 0, 300, 16, start, 64'($urandom), 2, 0.0);
    keep_fb_log = 1;
    u_source.gap_percent = 0;
    u_sink.set_mode(SinkAlways);
    a = check_channel[0];
    b = check_channel[1];
    filler = unmapped_channel();
    round = start;

    // 1. a round completed in cycle c, a duplicate of its first point d cycles later
    for (int d = 1; d <= 4; d++) begin
      u_source.push(shot_point(a, round, 1'b0));
      u_source.push(shot_point(b, round, 1'b0));
      repeat (d - 1) u_source.push(edge_filler(filler));
      u_source.push(shot_point(a, round, 1'b0));
      edge_probes.push_back('{b, round, a, round, 0});
      u_source.wait_idle();
      wait_cycles(40);
      round++;
    end

    // 2. 16 rounds with one point each force-closed together in cycle c, handed
    //    over from c + 5 one per cycle; a duplicate for one of them either side
    //    of its edge
    foreach (chains[k]) begin
      for (int extra = 1; extra <= 2; extra++) begin
        for (int j = 0; j < 16; j++) u_source.push(shot_point(a, round + 16'(j), 1'b0));
        u_source.push(shot_point(a, round + 16'd31, 1'b0));
        repeat (chains[k] + extra - 1) u_source.push(edge_filler(filler));
        u_source.push(shot_point(a, round + 16'(chains[k]), 1'b0));
        edge_probes.push_back('{a, round + 16'd31, a, round + 16'(chains[k]), chains[k]});
        u_source.wait_idle();
        wait_cycles(cfg_timeout + 100);
        round += 16'd32;
      end
    end

    // 3. the same force-close, then two out-of-range entries lead cycles later
    for (int lead_cycles = 2; lead_cycles <= 8; lead_cycles++) begin
      for (int j = 0; j < 16; j++) u_source.push(shot_point(a, round + 16'(j), 1'b0));
      u_source.push(shot_point(a, round + 16'd31, 1'b0));
      repeat (lead_cycles - 2) u_source.push(edge_filler(filler));
      u_source.push(shot_point(a, round + 16'd80, 1'b0));
      u_source.push(shot_point(b, round + 16'd80, 1'b0));
      edge_resyncs.push_back('{round, round + 16'd31, round + 16'd80});
      u_source.wait_idle();
      wait_cycles(100);
      round += 16'd81;
      send_rounds(round, 2);
      u_source.wait_idle();
      wait_cycles(100);
      round += 16'd2;
    end
    finish_run();

    foreach (edge_probes[p]) begin
      closed_at = edge_accepted(edge_probes[p].close_channel, edge_probes[p].close_round, 0,
                                close_status);
      probe_at = edge_accepted(edge_probes[p].probe_channel, edge_probes[p].probe_round, 1,
                               status);
      if (closed_at < 0 || probe_at < 0) begin
        fail($sformatf("handover edge: probe of round %0d not found", edge_probes[p].probe_round));
        continue;
      end
      // handed over in c + 5 + chain, below the base for entries from that minus 3
      expected = (probe_at + 3 >= closed_at + 5 + edge_probes[p].chain) ? ZqStLate :
                                                                          ZqStDuplicate;
      if (status != expected)
        fail($sformatf({"handover edge: round %0d closed in cycle %0d (place %0d), entry in ",
                        "cycle %0d is %0d, expected %0d"}, edge_probes[p].probe_round, closed_at,
                       edge_probes[p].chain, probe_at, status, expected));
      if (expected == ZqStLate) probes_late++;
      else probes_dup++;
    end

    foreach (edge_resyncs[r]) begin
      closed_at = edge_accepted(a, edge_resyncs[r].forcing, 0, status);
      resync_at = edge_accepted(b, edge_resyncs[r].far, 0, status);
      if (closed_at < 0 || resync_at < 0) begin
        fail("handover edge: resynchronisation not found");
        continue;
      end
      // rounds handed over by e + 4 stay: c + 5 + j <= e + 4
      handed = int'(resync_at - closed_at);
      if (handed > 16) handed = 16;
      for (int j = 0; j < handed; j++)
        if (frame_of(edge_resyncs[r].first + 16'(j)) == null)
          fail($sformatf({"handover edge: round %0d, handed over before the ",
                          "resynchronisation in cycle %0d, has no frame"},
                         edge_resyncs[r].first + 16'(j), resync_at));
      gap = null;
      foreach (frames[f])
        if (frames[f].kind == ZqFrameGap &&
            round_diff(frames[f].round, edge_resyncs[r].first) >= 0 &&
            round_diff(frames[f].round, edge_resyncs[r].far) <= 0)
          gap = frames[f];
      if (gap == null || gap.round != edge_resyncs[r].first + 16'(handed) ||
          gap.last != edge_resyncs[r].far)
        fail($sformatf({"handover edge: resynchronisation %0d cycles after the force-close: ",
                        "gap frame %0d to %0d, expected %0d to %0d"}, resync_at - closed_at, gap == null ? -1 : int'(gap.round),
                       gap == null ? -1 : int'(gap.last), edge_resyncs[r].first + 16'(handed),
                       edge_resyncs[r].far));
    end
    $display("handover edge: %0d probes DUPLICATE, %0d LATE, %0d resynchronisations",
             probes_dup, probes_late, edge_resyncs.size());
    if (probes_dup < 4 || probes_late < 4) fail("handover edge: probes on one side only");
  endtask
