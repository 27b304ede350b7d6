// Unit testbench of the trigger expander against a cycle-exact queue and grant model.
module tb_zq_trig_expander;

  import zq_pkg::*;

  localparam int F = ZqFeedlines;
  localparam int WindowClass = 0;
  localparam int OverrunClass = 1;
  localparam int MaxErrors = 20;

  typedef enum int {
    ModeMixed,
    ModeFlood,
    ModeWindows,
    ModeWindowFlood,
    ModeSparse,
    ModeRestart,
    ModeReset,
    Modes,
    ModeZeroGap  // back-to-back windows only, chosen by +test=zero_gap
  } mode_e;

  // Shortest window, 240 samples
  localparam int ZeroGapPeriod = 60;
  localparam int ZeroGapPhases = 8;
  // grant to the lane entry of its record, at the earliest
  localparam int EnterLatency = 5;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic restart = 1'b0;
  zq_map_entry_t [ZqCfgAdc.channels-1:0] map = '0;
  logic [F-1:0] entry_valid = '0;
  zq_trig_entry_t [F-1:0] entry = '0;
  logic [F-1:0] entry_ready;
  logic [F-1:0] enter_overrun = '0;
  logic [F-1:0] room;
  logic point_valid;
  zq_point_t point;
  zq_entry_info_t info;
  logic [F-1:0] desc_valid;
  zq_window_desc_t [F-1:0] desc;
  logic busy;

  always #1 clk = !clk;

  zq_trig_expander #(
      .Cfg(ZqCfgAdc)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .restart_i      (restart),
      .map_i          (map),
      .entry_valid_i  (entry_valid),
      .entry_i        (entry),
      .entry_ready_o  (entry_ready),
      .enter_overrun_i(enter_overrun),
      .room_o         (room),
      .point_valid_o  (point_valid),
      .point_o        (point),
      .info_o         (info),
      .desc_valid_o   (desc_valid),
      .desc_o         (desc),
      .busy_o         (busy)
  );

  // MODEL
  // Stimulus changes on the falling edge; the model and the checks run on the rising edge and
  // see the values of the cycle that ends there.
  zq_trig_entry_t queue[2][F][$];
  longint accepted_at[2][F][$];  // acceptance cycle of each queued trigger
  logic [ZqTones-1:0] granted[2][F];  // tones of each head already granted
  int pointer[2];
  int outstanding[F];  // OVERRUN entries granted and not yet in their lane
  bit expect_valid = 0;
  zq_point_t expect_point;
  zq_entry_info_t expect_info;

  // feedline stand-ins: the trigger offered in the next cycle, and the entries to drive
  bit [F-1:0] offer_valid = '0;
  zq_trig_entry_t offer[F];
  bit [F-1:0] next_entry_valid = '0;
  zq_trig_entry_t next_entry[F];
  bit next_restart = 0;
  bit next_reset = 0;
  bit draining = 0;
  bit burst = 0;  // every feedline offers a trigger in the cycle after a restart

  // stand-in for the tagger and the record join: the earliest lane entry of every OVERRUN entry
  // granted, in grant order, and the chance per cycle that the lane takes the oldest
  longint lane_wait[F][$];
  bit [F-1:0] next_enter = '0;
  int enter_percent[F];

  mode_e mode = ModeMixed;
  int mode_left = 0;
  int reset_left = 0;
  longint cyc = 0;
  longint clock_ts = 0;

  int errors = 0;
  int grants[2] = '{0, 0};
  int accepted_triggers = 0;
  int empty_masks = 0;
  int empty_window_descs = 0;
  int no_room_cycles = 0;
  int held_offers = 0;
  int contested_cycles = 0;
  int window_full = 0;
  int overrun_full = 0;
  int restarts = 0;
  int resets = 0;
  int mode_count[Modes];
  bit zero_gap = 0;
  int phase[F];
  longint phase_start = 0;
  int phase_count = 0;
  int window_wait_max = 0;  // acceptance to the last grant of a window trigger
  int leads = 0;
  int map_changes = 0;
  int credit_skips = 0;  // cycles with an OVERRUN head left out for want of credit
  int credit_skips_granted = 0;  // of these, cycles in which another OVERRUN head was granted

  function automatic void error(string what);
    errors++;
    if (errors <= MaxErrors) $error("cycle %0d: %s", cyc, what);
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < 2; c++) begin
      pointer[c] = F - 1;
      for (int f = 0; f < F; f++) begin
        queue[c][f].delete();
        accepted_at[c][f].delete();
        granted[c][f] = '0;
      end
    end
    expect_valid = 0;
    next_entry_valid = '0;
    offer_valid = '0;
    for (int f = 0; f < F; f++) begin
      outstanding[f] = 0;
      lane_wait[f].delete();
    end
    next_enter = '0;
  endfunction

  // The channel map is static and changes here only while nothing is queued.
  function automatic void random_map();
    for (int c = 0; c < ZqCfgAdc.channels; c++) begin
      map[c] = zq_map_entry_t'({$urandom, $urandom});
      map[c].enable = $urandom_range(99) < 70;
    end
  endfunction

  // Lead entry: the tone is enabled and no lower tone of the mask is.
  function automatic bit lead_of(int f, logic [ZqTones-1:0] mask, int tone);
    for (int t = 0; t < tone; t++) begin
      if (mask[t] && map[f*ZqTones+t].enable) return 0;
    end
    return map[f*ZqTones+tone].enable;
  endfunction

  function automatic bit model_idle();
    for (int c = 0; c < 2; c++) begin
      for (int f = 0; f < F; f++) begin
        if (queue[c][f].size() != 0) return 0;
      end
    end
    for (int f = 0; f < F; f++) begin
      if (outstanding[f] != 0) return 0;
    end
    return !expect_valid && (next_entry_valid == '0) && (entry_valid == '0);
  endfunction

  function automatic logic [ZqTones-1:0] random_mask(mode_e how);
    int pick = $urandom_range(99);
    if (how == ModeSparse) begin
      if (pick < 25) return '0;
      return ZqTones'(1) << $urandom_range(ZqTones - 1);
    end
    if (pick < 10) return '0;
    if (pick < 35) return '1;
    return ZqTones'($urandom);
  endfunction

  function automatic void new_offer(int f);
    int offer_percent;
    int overrun_percent;
    if (mode == ModeZeroGap) begin
      longint since;
      since = cyc + 1 - phase_start - longint'(phase[f]);
      offer_valid[f] = (since >= 0) && (since % ZeroGapPeriod == 0);
      offer[f] = '0;
      offer[f].trig.lane = 2'($urandom);
      offer[f].trig.tone_mask = '1;
      offer[f].trig.round = zq_round_t'($urandom);
      offer[f].timestamp = {32'($urandom), 32'($urandom)};
      offer[f].bank = 1'($urandom);
      return;
    end
    unique case (mode)
      ModeMixed: begin
        offer_percent   = 30;
        overrun_percent = 50;
      end
      ModeFlood: begin
        offer_percent   = 100;
        overrun_percent = 100;
      end
      ModeWindows: begin
        offer_percent   = 3;
        overrun_percent = 0;
      end
      ModeWindowFlood: begin
        offer_percent   = 100;
        overrun_percent = 80;
      end
      ModeSparse: begin
        offer_percent   = 50;
        overrun_percent = 40;
      end
      default: begin
        offer_percent   = 0;
        overrun_percent = 0;
      end
    endcase
    offer_valid[f] = $urandom_range(99) < offer_percent;
    offer[f] = '0;
    offer[f].trig.lane = 2'($urandom);
    offer[f].trig.tone_mask = random_mask(mode);
    offer[f].trig.round = zq_round_t'($urandom);
    offer[f].trig.final_round = 1'($urandom);
    offer[f].trig.prepared = ZqPrepW'($urandom);
    offer[f].timestamp = {32'($urandom), 32'($urandom)};
    offer[f].overrun = $urandom_range(99) < overrun_percent;
    offer[f].bank = 1'($urandom);
    offer[f].swap_late = offer[f].overrun && ($urandom_range(99) < 20);
    offer[f].out_of_range = $urandom_range(99) < 10;
  endfunction

  // Room after the entry offered this cycle, grants of this cycle not counted.
  function automatic bit expected_room(int f);
    int fill[2];
    fill[WindowClass]  = queue[WindowClass][f].size();
    fill[OverrunClass] = queue[OverrunClass][f].size();
    if (entry_valid[f] && entry[f].trig.tone_mask != '0) begin
      fill[entry[f].overrun?OverrunClass : WindowClass]++;
    end
    return (fill[WindowClass] < ZqExpWindowDepth) && (fill[OverrunClass] < ZqExpOverrunDepth);
  endfunction

  task automatic check_outputs();
    bit expect_busy;

    // Entry out, from the grant of the cycle before
    if (point_valid !== expect_valid) begin
      error($sformatf("point_valid_o %b, expected %b", point_valid, expect_valid));
    end else if (expect_valid) begin
      if (point !== expect_point) begin
        error($sformatf("point_o %h, expected %h", point, expect_point));
      end
      if (info !== expect_info) begin
        error($sformatf("info_o %h, expected %h", info, expect_info));
      end
    end

    // Entry stream, room and descriptors
    for (int f = 0; f < F; f++) begin
      bit want_desc = entry_valid[f] && !entry[f].overrun;
      if (entry_ready[f] !== 1'b1) error($sformatf("entry_ready_o[%0d] low", f));
      if (room[f] !== expected_room(f)) begin
        error($sformatf("room_o[%0d] %b, expected %b", f, room[f], expected_room(f)));
      end
      if (desc_valid[f] !== want_desc) begin
        error($sformatf("desc_valid_o[%0d] %b, expected %b", f, desc_valid[f], want_desc));
      end else if (want_desc) begin
        if (desc[f].records !== ZqToneCountW'($countones(entry[f].trig.tone_mask))) begin
          error($sformatf(
                "desc_o[%0d].records %0d for mask %b", f, desc[f].records, entry[f].trig.tone_mask
                ));
        end
        if (desc[f].bank !== entry[f].bank) error($sformatf("desc_o[%0d].bank wrong", f));
      end
    end

    expect_busy = expect_valid;
    for (int c = 0; c < 2; c++) begin
      for (int f = 0; f < F; f++) begin
        if (queue[c][f].size() != 0) expect_busy = 1;
      end
    end
    if (busy !== expect_busy) error($sformatf("busy_o %b, expected %b", busy, expect_busy));
  endtask

  // One grant from the queues as they stand at the start of the cycle.
  task automatic model_grant();
    int grant_class = -1;
    int grant_feedline = -1;
    zq_trig_entry_t head;
    logic [ZqTones-1:0] left;
    int tone = 0;

    expect_valid = 0;
    for (int c = 0; c < 2 && grant_class < 0; c++) begin
      for (int step = 1; step <= F; step++) begin
        int f = (pointer[c] + step) % F;
        if (queue[c][f].size() != 0 &&
            (c == WindowClass || outstanding[f] < ZqJoinOverrunDepth)) begin
          grant_class = c;
          grant_feedline = f;
          break;
        end
      end
    end

    for (int f = 0; f < F; f++) begin
      if (queue[OverrunClass][f].size() != 0 && outstanding[f] >= ZqJoinOverrunDepth) begin
        credit_skips++;
        if (grant_class == OverrunClass) credit_skips_granted++;
        break;
      end
    end
    if (grant_class < 0) return;

    for (int f = 0; f < F; f++) begin
      if (grant_class == WindowClass && queue[OverrunClass][f].size() != 0) begin
        contested_cycles++;
        break;
      end
    end

    head = queue[grant_class][grant_feedline][0];
    left = head.trig.tone_mask & ~granted[grant_class][grant_feedline];
    while (!left[tone]) tone++;
    granted[grant_class][grant_feedline][tone] = 1'b1;
    pointer[grant_class] = grant_feedline;
    grants[grant_class]++;
    if (grant_class == OverrunClass) begin
      outstanding[grant_feedline]++;
      lane_wait[grant_feedline].push_back(cyc + EnterLatency);
    end

    expect_valid = 1;
    expect_point = '0;
    expect_point.prepared = head.trig.prepared;
    expect_point.final_round = head.trig.final_round;
    expect_point.round = head.trig.round;
    expect_point.channel = ZqChannelW'(grant_feedline * ZqTones + tone);
    expect_info.timestamp = head.timestamp;
    expect_info.bank = head.bank;
    expect_info.overrun = head.overrun;
    expect_info.swap_late = head.swap_late;
    expect_info.out_of_range = head.out_of_range;
    expect_info.lead = lead_of(grant_feedline, head.trig.tone_mask, tone);
    if (expect_info.lead) leads++;

    if ((head.trig.tone_mask & ~granted[grant_class][grant_feedline]) == '0) begin
      longint waited;
      void'(queue[grant_class][grant_feedline].pop_front());
      waited = cyc - accepted_at[grant_class][grant_feedline].pop_front();
      if (grant_class == WindowClass && waited > window_wait_max) window_wait_max = int'(waited);
      granted[grant_class][grant_feedline] = '0;
    end
  endtask

  task automatic model_take();
    for (int f = 0; f < F; f++) begin
      int c;
      if (!entry_valid[f]) continue;
      if (entry[f].trig.tone_mask == '0) begin
        empty_masks++;
        if (!entry[f].overrun) empty_window_descs++;
        continue;
      end
      c = entry[f].overrun ? OverrunClass : WindowClass;
      if (queue[c][f].size() >= ((c == WindowClass) ? ZqExpWindowDepth : ZqExpOverrunDepth)) begin
        error($sformatf("feedline %0d: a trigger was accepted without room", f));
      end
      queue[c][f].push_back(entry[f]);
      accepted_at[c][f].push_back(cyc - 1);
      if (c == WindowClass && queue[c][f].size() == ZqExpWindowDepth) window_full++;
      if (c == OverrunClass && queue[c][f].size() == ZqExpOverrunDepth) overrun_full++;
    end
  endtask

  // Zero-gap phases: every feedline together, then at random offsets within one window. A phase
  // starts a window after the last trigger of the one before, so no trigger comes early.
  task automatic next_zero_gap_phase();
    phase_start = cyc + 1 + ZeroGapPeriod;
    for (int f = 0; f < F; f++) begin
      phase[f] = (phase_count == 0) ? 0 : $urandom_range(ZeroGapPeriod - 1);
    end
    phase_count++;
    mode_left = 20 * ZeroGapPeriod;
  endtask

  task automatic next_mode();
    if (zero_gap) begin
      next_zero_gap_phase();
      return;
    end
    mode = mode_e'($urandom_range(Modes - 1));
    mode_count[mode]++;
    // lanes that take OVERRUN records at once, slowly or hardly at all
    for (int f = 0; f < F; f++) begin
      int pick = $urandom_range(99);
      enter_percent[f] = (pick < 40) ? 100 : (pick < 65) ? 50 : (pick < 85) ? 15 : 3;
    end
    unique case (mode)
      ModeRestart: mode_left = 4000;  // stop, drain, restart
      ModeReset: mode_left = $urandom_range(3, 40);  // traffic, then reset in the middle of it
      default: mode_left = $urandom_range(100, 1500);
    endcase
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_outputs();
      model_grant();
      if (restart) begin
        pointer[WindowClass]  = F - 1;
        pointer[OverrunClass] = F - 1;
      end
      model_take();

      // Lane entries of OVERRUN records: the credit comes back in the next cycle, and the stand-in
      // picks the entries of the next cycle.
      for (int f = 0; f < F; f++) begin
        if (enter_overrun[f]) begin
          if (outstanding[f] == 0) error($sformatf("feedline %0d: lane entry without a grant", f));
          else outstanding[f]--;
        end
        next_enter[f] = lane_wait[f].size() != 0 && lane_wait[f][0] <= cyc + 1 &&
            $urandom_range(99) < enter_percent[f];
        if (next_enter[f]) void'(lane_wait[f].pop_front());
      end

      // Feedline stand-ins: a trigger offered now is accepted when room_o is high, and leaves
      // the feedline's queue in the next cycle.
      for (int f = 0; f < F; f++) begin
        next_entry_valid[f] = offer_valid[f] && room[f];
        if (offer_valid[f] && room[f]) begin
          next_entry[f] = offer[f];
          accepted_triggers++;
        end
        if (offer_valid[f] && !room[f]) begin
          held_offers++;
          if (zero_gap) error($sformatf("feedline %0d: zero-gap window trigger held off", f));
        end
        if (!room[f]) no_room_cycles++;
        if (!offer_valid[f] || room[f]) new_offer(f);
      end

      // Phase control
      next_restart = 0;
      next_reset   = 0;
      if (draining) begin
        offer_valid = '0;
      end else if (mode == ModeRestart) begin
        offer_valid = '0;
        if (model_idle() && !busy && mode_left > 1) begin
          random_map();
          map_changes++;
          next_restart = 1;
          restarts++;
          mode_left = 1;
        end
      end
      if (!draining && mode == ModeReset && mode_left == 1) begin
        next_reset = 1;
        resets++;
      end
      mode_left--;
      if (mode_left <= 0 && !draining) next_mode();

      // The round-robin pointers are seen only when several feedlines wait at once.
      if (burst) begin
        for (int f = 0; f < F; f++) begin
          new_offer(f);
          offer_valid[f] = 1'b1;
          offer[f].trig.tone_mask[0] = 1'b1;
        end
      end
      burst = next_restart;
      cyc++;
    end
  end

  always @(negedge clk) begin
    if (next_reset) begin
      next_reset = 0;
      rst_n <= 1'b0;
      reset_left = $urandom_range(1, 4);
      model_reset();
    end else if (!rst_n && reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n <= 1'b1;
    end
    entry_valid   <= next_entry_valid;
    enter_overrun <= next_enter;
    for (int f = 0; f < F; f++) begin
      entry[f] <= next_entry_valid[f] ? next_entry[f] : zq_trig_entry_t'('x);
    end
    restart <= next_restart;
  end

  // RUN
  int cycles;

  initial begin
    string test;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 60000;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!(test inside {"random", "zero_gap"})) $fatal(1, "expander: no test named %s", test);
    zero_gap = test == "zero_gap";
    model_reset();
    random_map();
    foreach (mode_count[m]) mode_count[m] = 0;
    foreach (enter_percent[f]) enter_percent[f] = 100;
    mode_left = 300;
    if (zero_gap) begin
      mode = ModeZeroGap;
      next_zero_gap_phase();
      for (int f = 0; f < F; f++) new_offer(f);
    end
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;

    wait (cyc >= cycles);

    // drain: no new triggers, and every lane takes OVERRUN records at once
    @(negedge clk);
    draining = 1;
    foreach (enter_percent[f]) enter_percent[f] = 100;
    wait (rst_n);
    repeat (200) @(negedge clk);
    while (!model_idle() && cyc < cycles + 2000) @(negedge clk);
    if (!model_idle()) error("model not idle after the drain");
    if (busy !== 1'b0) error("busy_o high after the drain");
    if (!rst_n) error("still in reset at the end");

    if (zero_gap) begin
      if (phase_count < ZeroGapPhases) error("too few zero-gap phases");
      if (grants[WindowClass] != accepted_triggers * ZqTones) error("zero gap: grants lost");
      if (window_wait_max > 33) begin
        error($sformatf(
              "a window trigger left its queue %0d cycles after acceptance", window_wait_max));
      end
      $display("expander: zero gap, %0d cycles, %0d triggers in %0d phases, %0d held offers", cyc,
               accepted_triggers, phase_count, held_offers);
      $display("expander: a window trigger left its queue at most %0d cycles after acceptance",
               window_wait_max);
      if (errors != 0) $fatal(1, "expander: %0d errors", errors);
      $display("expander: PASS");
      $finish;
    end

    // every situation the checks are meant for must have happened
    if (grants[WindowClass] < 1000) error("too few window grants");
    if (grants[OverrunClass] < 1000) error("too few OVERRUN grants");
    if (contested_cycles < 100) error("too few window grants over waiting OVERRUN triggers");
    if (empty_window_descs < 20) error("too few window triggers with an empty mask");
    if (held_offers < 100) error("too few triggers held by a low room_o");
    if (window_full < 10) error("window queue never full");
    if (overrun_full < 10) error("OVERRUN queue never full");
    if (restarts < 2) error("too few restarts");
    if (leads < 1000 || leads > grants[WindowClass] + grants[OverrunClass] - 1000) begin
      error($sformatf("%0d lead entries, too few or too many", leads));
    end
    if (resets < 2) error("too few resets");
    if (credit_skips < 100 || credit_skips_granted < 20) begin
      error("too few OVERRUN heads left out for want of credit");
    end

    $display("expander: %0d cycles, %0d triggers, %0d window and %0d OVERRUN grants", cyc,
             accepted_triggers, grants[WindowClass], grants[OverrunClass]);
    $display("expander: %0d contested, %0d empty masks (%0d window), %0d held offers",
             contested_cycles, empty_masks, empty_window_descs, held_offers);
    $display("expander: queues full %0d window, %0d OVERRUN; %0d restarts, %0d resets",
             window_full, overrun_full, restarts, resets);
    $display("expander: %0d lead entries, %0d channel maps", leads, map_changes + 1);
    $display(
        "expander: %0d cycles with an OVERRUN head out of credit, %0d of them granting another",
        credit_skips, credit_skips_granted);
    if (errors != 0) $fatal(1, "expander: %0d errors", errors);
    $display("expander: PASS");
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "expander: timeout");
  end

endmodule
