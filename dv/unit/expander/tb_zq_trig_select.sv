// Unit testbench of the trigger select against a model of the acceptance-cycle rules.
module tb_zq_trig_select;

  import zq_pkg::*;

  localparam int F = ZqFeedlines;
  localparam int Channels = ZqCfgAdc.channels;
  localparam int Window = ZqCfgAdc.held_rounds;
  localparam int MaxErrors = 20;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [F-1:0] trig_valid = '0;
  zq_trigger_t [F-1:0] trig = '0;
  logic [F-1:0] trig_ready = '0;
  logic active_bank = 1'b0;
  logic swap_pending = 1'b0;
  zq_round_t r_swap = '0;
  zq_round_t base = '0;
  zq_map_entry_t [Channels-1:0] map = '0;
  logic resync = 1'b0;
  zq_round_t resync_round = '0;
  logic restart = 1'b0;
  logic [F-1:0] lane_enter_valid = '0;
  logic [F-1:0] lane_enter_bank = '0;
  logic [F-1:0] bank;
  logic [F-1:0] out_of_range;
  logic newest_valid;
  zq_round_t newest_round;
  logic bank_select_valid;
  logic bank_select;
  logic [1:0] inflight;
  logic busy;

  always #1 clk = !clk;

  zq_trig_select #(
      .Cfg(ZqCfgAdc)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .trig_valid_i       (trig_valid),
      .trig_i             (trig),
      .trig_ready_i       (trig_ready),
      .active_bank_i      (active_bank),
      .swap_pending_i     (swap_pending),
      .swap_reached_i     (1'b0),
      .r_swap_i           (r_swap),
      .base_i             (base),
      .map_i              (map),
      .resync_i           (resync),
      .resync_round_i     (resync_round),
      .restart_i          (restart),
      .lane_enter_valid_i (lane_enter_valid),
      .lane_enter_bank_i  (lane_enter_bank),
      .bank_o             (bank),
      .swap_late_o        (),
      .out_of_range_o     (out_of_range),
      .newest_valid_o     (newest_valid),
      .newest_round_o     (newest_round),
      .bank_select_valid_o(bank_select_valid),
      .bank_select_o      (bank_select),
      .inflight_o         (inflight),
      .busy_o             (busy)
  );

  // MODEL
  // Stimulus changes on the falling edge; the model and the checks run on the rising edge.
  bit highest_valid = 0;
  zq_round_t highest = '0;
  longint in_flight[2] = '{0, 0};  // records accepted in earlier cycles, not yet in their lane
  longint ready_to_enter[2] = '{0, 0};  // of those, the ones accepted two or more cycles ago
  longint accepted_last[2] = '{0, 0};
  longint cyc = 0;
  zq_round_t last_candidates[$];  // accepted in the cycle before, in range with an enabled tone
  bit last_resync = 0;
  zq_round_t last_resync_round;

  int errors = 0;
  int accepted = 0;
  int raised = 0;
  int multi_raise = 0;
  int far_seen = 0;
  int late_seen = 0;
  int new_bank_seen = 0;
  int resyncs = 0;
  int restarts = 0;
  int wraps = 0;

  function automatic void error(string what);
    errors++;
    if (errors <= MaxErrors) $error("cycle %0d: %s", cyc, what);
  endfunction

  function automatic int distance(zq_round_t a, zq_round_t b);
    return int'(round_diff(a, b));
  endfunction

  always @(posedge clk) begin
    if (rst_n) check_cycle();
  end

  task automatic check_cycle();
    begin
      bit want_valid;
      zq_round_t want_round;
      bit any_accept = 0;
      bit chose_active = 0;
      int raises = 0;
      longint add[2] = '{0, 0};
      int leave[2] = '{0, 0};

      // Decisions of every port
      for (int f = 0; f < F; f++) begin
        int d = distance(trig[f].round, base);
        bit want_bank = (swap_pending && distance(
            trig[f].round, r_swap
        ) >= 0) ? !active_bank : active_bank;
        if (bank[f] !== want_bank)
          error($sformatf("bank_o[%0d] %b, expected %b", f, bank[f], want_bank));
        if (out_of_range[f] !== (d >= Window)) begin
          error($sformatf("out_of_range_o[%0d] %b at distance %0d", f, out_of_range[f], d));
        end
      end

      // Highest round, as registered: the resynchronisation of the cycle before sets it, then the
      // triggers accepted in the cycle before (in range, an enabled tone) take the later round.
      want_valid = highest_valid;
      want_round = highest;
      if (last_resync) begin
        want_valid = 1;
        want_round = last_resync_round;
      end
      foreach (last_candidates[k]) begin
        if (!want_valid || distance(last_candidates[k], want_round) > 0) begin
          want_valid = 1;
          want_round = last_candidates[k];
          raises++;
        end
      end
      if (raises != 0) raised++;
      if (raises > 1) multi_raise++;
      if (newest_valid !== want_valid) begin
        error($sformatf("newest_valid_o %b, expected %b", newest_valid, want_valid));
      end else if (want_valid && newest_round !== want_round) begin
        error($sformatf("newest_round_o %0d, expected %0d", newest_round, want_round));
      end
      if (restart) begin
        highest_valid = 0;
        highest = '0;
      end else begin
        highest_valid = want_valid;
        highest = want_round;
      end

      // Triggers accepted now
      last_candidates.delete();
      last_resync = resync && !restart;
      last_resync_round = resync_round;
      for (int f = 0; f < F; f++) begin
        bit mapped = 0;
        int d;
        if (!(trig_valid[f] && trig_ready[f])) continue;
        any_accept = 1;
        accepted++;
        if (bank[f] == active_bank) chose_active = 1;
        else new_bank_seen++;
        add[bank[f]] += $countones(trig[f].tone_mask);
        d = distance(trig[f].round, base);
        if (d >= Window) far_seen++;
        if (d < 0) late_seen++;
        for (int t = 0; t < ZqTones; t++) begin
          if (trig[f].tone_mask[t] && map[f*ZqTones+t].enable) mapped = 1;
        end
        if (d >= 0 && d < Window && mapped && !restart) last_candidates.push_back(trig[f].round);
      end

      // Bank select
      if (bank_select_valid !== any_accept) error("bank_select_valid_o wrong");
      else if (any_accept && bank_select !== (chose_active ? active_bank : !active_bank)) begin
        error("bank_select_o wrong");
      end

      // Records in flight
      for (int f = 0; f < F; f++) begin
        if (lane_enter_valid[f]) leave[lane_enter_bank[f]]++;
      end
      for (int b = 0; b < 2; b++) begin
        bit want_inflight = in_flight[b] != 0;
        if (inflight[b] !== want_inflight) begin
          error($sformatf("inflight_o[%0d] %b with %0d records", b, inflight[b], in_flight[b]));
        end
        in_flight[b] += add[b] - leave[b];
        ready_to_enter[b] += accepted_last[b] - leave[b];
        accepted_last[b] = add[b];
      end
      if (busy !== |inflight) error("busy_o differs from inflight_o");
      cyc++;
    end
  endtask

  // STIMULUS
  int phase_left = 0;
  int near_percent = 80;
  int accept_percent = 50;
  int resync_wait = 0;
  bit restart_next = 0;
  zq_round_t resync_target;

  function automatic zq_round_t random_round();
    int pick = $urandom_range(99);
    if (pick < near_percent) return base + zq_round_t'($urandom_range(Window + 2)) - zq_round_t'(2);
    if (pick < 95) return base + zq_round_t'($urandom_range(200)) - zq_round_t'(60);
    return zq_round_t'($urandom);
  endfunction

  always @(negedge clk) begin
    if (rst_n) drive_cycle();
  end

  task automatic drive_cycle();
    begin
      bit stop = 0;

      if (phase_left <= 0) begin
        phase_left = $urandom_range(50, 500);
        near_percent = $urandom_range(40, 100);
        accept_percent = $urandom_range(5, 100);
        foreach (map[c]) map[c].enable <= 1'($urandom_range(99) < 70);
        if ($urandom_range(99) < 30) base <= zq_round_t'(16'hffe0 + $urandom_range(24));
      end
      phase_left--;

      // Window base: steps forward, and jumps past a resynchronisation's round a few cycles
      // after it is reported.
      resync  <= 1'b0;
      restart <= 1'b0;
      if (resync_wait > 0) begin
        resync_wait--;
        if (resync_wait == 0) base <= resync_target + zq_round_t'(1);
      end else if (!restart_next && $urandom_range(999) < 3) begin
        resync_target = base + zq_round_t'($urandom_range(Window, 3000));
        resync <= 1'b1;
        resync_round <= resync_target;
        resync_wait = 4;
        resyncs++;
      end else if ($urandom_range(99) < 10) begin
        base <= base + zq_round_t'(1);
      end
      if (base == 16'hffff) wraps++;
      // A restart comes only after a cycle without triggers, as the block is drained then.
      if (restart_next) begin
        restart <= 1'b1;
        stop = 1;
        restart_next = 0;
        restarts++;
      end else if (resync_wait == 0 && $urandom_range(999) < 3) begin
        restart_next = 1;
        stop = 1;
      end

      // Epoch state
      if ($urandom_range(99) < 2) begin
        swap_pending <= !swap_pending;
        r_swap <= base + zq_round_t'($urandom_range(40)) - zq_round_t'(4);
        if (swap_pending) active_bank <= !active_bank;
      end

      // Trigger ports, held back while many records are in flight as the queues would
      if (in_flight[0] + in_flight[1] > 400) stop = 1;
      for (int f = 0; f < F; f++) begin
        trig_valid[f] <= !stop && ($urandom_range(99) < accept_percent);
        trig_ready[f] <= $urandom_range(99) < 70;
        trig[f].lane <= 2'($urandom);
        trig[f].tone_mask <= ($urandom_range(99) < 10) ? '0 : ZqTones'($urandom);
        trig[f].round <= random_round();
        trig[f].final_round <= 1'($urandom);
        trig[f].prepared <= ZqPrepW'($urandom);
      end

      // Lane entries, only of records accepted two or more cycles ago
      begin
        longint left[2];
        left[0] = ready_to_enter[0];
        left[1] = ready_to_enter[1];
        for (int f = 0; f < F; f++) begin
          int b = $urandom_range(1);
          bit go = $urandom_range(99) < 40;
          if (go && left[b] == 0) b = 1 - b;
          go = go && left[b] != 0;
          lane_enter_valid[f] <= go;
          lane_enter_bank[f]  <= 1'(b);
          if (go) left[b]--;
        end
      end
    end
  endtask

  // RUN
  int cycles;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    wait (cyc >= cycles);
    $display("trig_select: %0d cycles, %0d triggers, %0d raised the highest round (%0d by several)",
             cyc, accepted, raised, multi_raise);
    $display("trig_select: %0d far, %0d late, %0d to the new bank, %0d resyncs, %0d restarts",
             far_seen, late_seen, new_bank_seen, resyncs, restarts);
    if (raised < 1000 || multi_raise < 20 || far_seen < 1000 || late_seen < 1000 ||
        new_bank_seen < 1000 || resyncs < 20 || restarts < 20 || wraps < 5) begin
      error("a situation of the checks happened too rarely");
    end
    if (errors != 0) $fatal(1, "trig_select: %0d errors", errors);
    $display("trig_select: PASS");
    $finish;
  end

endmodule
