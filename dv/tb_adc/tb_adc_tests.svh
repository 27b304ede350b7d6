  // COMMON STATE OF THE TESTS
  localparam int LeadCycles = 4;  // a planned trigger is queued at least this far ahead

  zq_adc_setup_t cur;  // set-up in force
  longint unsigned plan_end[Feedlines];  // window end E as the tests planned it
  longint unsigned plan_last[Feedlines];  // latest planned acceptance cycle
  longint unsigned planned[Feedlines][$];  // planned acceptance cycles, in order
  longint unsigned planned_records = 0;  // tones of every planned trigger

  // SET-UP HELPERS
  function automatic int window_len(int f);
    return cur.decim[f] * cur.boxcars[f];
  endfunction

  function automatic logic [31:0] map_word(bit role, int index, int qubit);
    zq_map_entry_t entry;
    entry = '0;
    entry.enable = 1'b1;
    entry.role = zq_role_e'(role);
    entry.index = 8'(index);
    entry.qubit = 8'(qubit);
    return entry;
  endfunction

  // Every channel a check, so that every round needs all four feedlines.
  function automatic void all_checks(ref zq_adc_setup_t setup);
    for (int c = 0; c < Channels; c++) setup.map[c] = map_word(ZqRoleCheck, c, c + 100);
  endfunction

  // Only the tones of feedline f are checks.
  function automatic void checks_on(ref zq_adc_setup_t setup, input int f);
    for (int c = 0; c < Channels; c++) setup.map[c] = '0;
    for (int t = 0; t < Tones; t++) setup.map[8*f+t] = map_word(ZqRoleCheck, t, t);
  endfunction

  function automatic void set_window(ref zq_adc_setup_t setup, input int f, input int d,
                                     input int b, input int align);
    setup.decim[f] = d;
    setup.boxcars[f] = b;
    setup.align[f] = align;
  endfunction

  // The shortest TIMEOUT the range rules allow for the set-up, plus a margin.
  function automatic int unsigned timeout_for(zq_adc_setup_t setup, int unsigned margin);
    int longest = 0;
    for (int f = 0; f < Feedlines; f++)
      if (setup.decim[f] * setup.boxcars[f] > longest) longest = setup.decim[f] * setup.boxcars[f];
    return (longest + 3) / 4 + ZqAdcTimeoutMargin + margin;
  endfunction

  // Tones of feedline f that a round of the given kind expects.
  function automatic int tone_mask(int f, bit final_round);
    zq_map_entry_t entry;
    int mask = 0;
    for (int t = 0; t < Tones; t++) begin
      entry = cur.map[8*f+t];
      if (entry.enable && (entry.role == ZqRoleCheck || final_round)) mask |= 1 << t;
    end
    return mask;
  endfunction

  function automatic int check_count();
    zq_map_entry_t entry;
    int count = 0;
    for (int c = 0; c < Channels; c++) begin
      entry = cur.map[c];
      if (entry.enable && entry.role == ZqRoleCheck) count++;
    end
    return count;
  endfunction

  function automatic int popcount(int mask);
    return $countones(mask[Tones-1:0]);
  endfunction

  function automatic void plan_reset();
    foreach (plan_end[f]) begin
      plan_end[f] = 0;
      plan_last[f] = 0;
      planned[f].delete();
    end
    planned_records = 0;
  endfunction

  // Reset, then the whole firmware set-up.
  task automatic begin_run(zq_adc_setup_t setup);
    env_reset(8);
    cur = setup;
    plan_reset();
    env_configure(setup);
  endtask

  // TRIGGER PLACEMENT
  // Queues a trigger on feedline f whose window would start at sample s. A
  // start that the driver can no longer reach, or that would come before a
  // trigger already queued, moves on by whole words, so its lane stays.
  task automatic place(input int f, input longint unsigned s, input int mask, input int round,
                       input bit final_round, input int prepared,
                       output longint unsigned placed);
    longint unsigned earliest;
    longint unsigned at;
    earliest = 4 * (cycle + LeadCycles) + longint'(cur.align[f]);
    if (planned[f].size() != 0 && 4 * (plan_last[f] + 1) + cur.align[f] > earliest)
      earliest = 4 * (plan_last[f] + 1) + longint'(cur.align[f]);
    if (s < earliest) s += 4 * ((earliest - s + 3) / 4);
    at = (s - longint'(cur.align[f])) / 4;
    env_trigger(f, int'((s - longint'(cur.align[f])) % 4), mask, round, final_round, prepared,
                at);
    planned[f].push_back(at);
    plan_last[f] = at;
    planned_records += popcount(mask);
    if (s >= plan_end[f]) plan_end[f] = s + longint'(window_len(f));
    placed = s;
  endtask

  // The next window of feedline f, gap samples after the planned end.
  task automatic window_after(input int f, input int gap, input int mask, input int round,
                              input bit final_round, input int prepared);
    longint unsigned s;
    place(f, plan_end[f] + longint'(gap), mask, round, final_round, prepared, s);
  endtask

  // A window of feedline f that starts at the given lane, at least min_gap
  // samples after the planned end.
  task automatic window_at_lane(input int f, input int lane, input int min_gap, input int mask,
                                input int round, input bit final_round, input int prepared);
    longint unsigned s;
    longint unsigned placed;
    s = plan_end[f] + longint'(min_gap);
    while (int'((s - longint'(cur.align[f])) % 4) != lane) s++;
    place(f, s, mask, round, final_round, prepared, placed);
    if (int'((placed - longint'(cur.align[f])) % 4) != lane)
      env_fail($sformatf("test: window on feedline %0d planned at lane %0d", f, lane));
  endtask

  // An OVERRUN trigger on feedline f, offset samples into its planned window,
  // or as early after that as the driver can still reach. None is placed
  // when the window has passed by then.
  task automatic overrun_into(input int f, input int offset, input int mask, input int round,
                              input bit final_round, input int prepared, output bit placed);
    longint unsigned earliest;
    longint unsigned s;
    earliest = 4 * (cycle + LeadCycles) + longint'(cur.align[f]);
    if (planned[f].size() != 0 && 4 * (plan_last[f] + 1) + cur.align[f] > earliest)
      earliest = 4 * (plan_last[f] + 1) + longint'(cur.align[f]);
    placed = 0;
    if (plan_end[f] < longint'(window_len(f)) || plan_end[f] <= earliest) return;
    s = plan_end[f] - longint'(window_len(f)) + longint'(offset);
    if (s < earliest) s = earliest + longint'($urandom_range(3, 0));
    if (s >= plan_end[f]) return;
    place(f, s, mask, round, final_round, prepared, s);
    placed = 1;
  endtask

  // One round: a window on every feedline of the mask that has tones to send,
  // each gap samples after the feedline's planned end. A feedline that has
  // fallen behind the others (after a silence) starts with the latest, so
  // that no feedline runs rounds ahead and force-closes the others' rounds.
  task automatic send_round(input int round, input bit final_round, input int gap = 0,
                            input int feedlines = 4'hf);
    longint unsigned s[Feedlines];
    longint unsigned latest, placed;
    int mask[Feedlines];
    latest = 0;
    for (int f = 0; f < Feedlines; f++) begin
      mask[f] = feedlines[f] ? tone_mask(f, final_round) : 0;
      s[f] = plan_end[f] + longint'(gap);
      if (mask[f] != 0 && s[f] > latest) latest = s[f];
    end
    for (int f = 0; f < Feedlines; f++) begin
      if (mask[f] == 0) continue;
      if (s[f] + 256 < latest) s[f] = latest - 256 + s[f] % 4;
      place(f, s[f], mask[f], round, final_round, $urandom_range(3, 0), placed);
    end
  endtask

  function automatic int max_queued();
    int most = 0;
    for (int f = 0; f < Feedlines; f++) if (env_queued(f) > most) most = env_queued(f);
    return most;
  endfunction

  // Keeps the driver's queues short, so that the test follows the block.
  task automatic pace(input int ahead = 1);
    while (max_queued() > ahead) @(posedge clk);
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // RESTART written here, so that a refusal is seen; the model is told when
  // it is taken.
  task automatic try_restart(output bit ok);
    logic [1:0] resp;
    env_axil_write(ZqRegCtrl, 32'h2 | 32'(env_enabled), resp);
    ok = resp == ZqRespOkay;
    if (ok) env_note_restart();
  endtask

  // Every queued trigger accepted, then ENABLE cleared and the block drained.
  task automatic drain_all(input int max_cycles = 200_000);
    env_wait_accepted(-1);
    env_enable(0);
    env_wait_drained(max_cycles);
  endtask

  // TEST EXPECTATIONS
  // Each planned trigger was accepted in its planned cycle.
  task automatic expect_placed();
    int index[Feedlines];
    foreach (index[f]) index[f] = 0;
    foreach (env_trig_log[k]) begin
      int f = env_trig_log[k].f;
      if (index[f] >= planned[f].size()) begin
        env_fail($sformatf("test: unplanned trigger on feedline %0d at cycle %0d", f,
                           env_trig_log[k].cycle));
      end else if (env_trig_log[k].cycle != planned[f][index[f]]) begin
        env_fail($sformatf("test: trigger %0d of feedline %0d accepted at cycle %0d, planned %0d",
                           index[f], f, env_trig_log[k].cycle, planned[f][index[f]]));
      end
      index[f]++;
    end
    foreach (index[f])
      if (index[f] != planned[f].size())
        env_fail($sformatf("test: feedline %0d accepted %0d of %0d planned triggers", f, index[f],
                           planned[f].size()));
  endtask

  function automatic longint unsigned all_records();
    longint unsigned total = 0;
    foreach (env_fb_records[f]) total += env_fb_records[f];
    return total;
  endfunction

  // Every frame names the next round: detector and final frames one round,
  // gap frames a range, each round once, starting at first and ending before
  // stop.
  function automatic void expect_round_order(input logic [15:0] first, input logic [15:0] stop);
    logic [15:0] next = first;
    foreach (env_frame_log[k]) begin
      if (env_frame_log[k].round != next) begin
        env_fail($sformatf("test: frame %0d (kind %0d) names round %0d, expected %0d", k,
                           env_frame_log[k].kind, env_frame_log[k].round, next));
        return;
      end
      next = (env_frame_log[k].kind == ZqFrameGap) ? env_frame_log[k].last + 16'd1 : next + 16'd1;
    end
    if (next != stop)
      env_fail($sformatf("test: frames end before round %0d, expected %0d", next, stop));
  endfunction

  function automatic void expect_equal(input string what, input longint seen,
                                       input longint expected);
    if (seen != expected)
      env_fail($sformatf("test: %s is %0d, expected %0d", what, seen, expected));
  endfunction

  function automatic void expect_at_most(input string what, input longint seen,
                                         input longint limit);
    if (seen > limit)
      env_fail($sformatf("test: %s is %0d, at most %0d allowed", what, seen, limit));
  endfunction

  function automatic void expect_at_least(input string what, input longint seen,
                                          input longint limit);
    if (seen < limit) env_fail($sformatf("test: %s is %0d, the test needs %0d", what, seen, limit));
  endfunction

  // RAW REGISTER ACCESS WITH AN EXPECTED RESPONSE
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [1:0] expected = ZqRespOkay,
                           input logic [3:0] strb = 4'hf);
    logic [1:0] resp;
    env_axil_write(addr, data, resp, strb);
    if (resp != expected)
      env_fail($sformatf("test: write 0x%04h <= 0x%08h answered %0d, expected %0d", addr, data,
                         resp, expected));
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          input logic [1:0] expected = ZqRespOkay);
    logic [1:0] resp;
    env_axil_read(addr, data, resp);
    if (resp != expected)
      env_fail($sformatf("test: read 0x%04h answered %0d, expected %0d", addr, resp, expected));
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) != (expected & mask))
      env_fail($sformatf("test: register 0x%04h reads 0x%08h, expected 0x%08h (mask 0x%08h)",
                         addr, data, expected, mask));
  endtask

  task automatic read_status(output logic [31:0] status);
    reg_read(ZqRegStatus, status);
  endtask

  task automatic counter_value(input zq_counter_e counter, output logic [31:0] value);
    reg_read(ZqRegCounterBase + 16'(4 * int'(counter)), value);
  endtask

  function automatic int plusarg_or(input string name, input int value);
    int given;
    if ($value$plusargs({name, "=%d"}, given)) return given;
    return value;
  endfunction

  `include "tb_adc_tests_windows.svh"
  `include "tb_adc_tests_rounds.svh"
  `include "tb_adc_tests_swap.svh"
  `include "tb_adc_tests_control.svh"
  `include "tb_adc_tests_random.svh"
  `include "tb_adc_tests_refusals.svh"
  `include "tb_adc_tests_out_of_step.svh"
  `include "tb_adc_tests_swap_effect.svh"
  `include "tb_adc_tests_limits.svh"
  `include "tb_adc_tests_wide.svh"
  `include "tb_adc_tests_wrap.svh"
  `include "tb_adc_tests_directed.svh"
  `include "tb_adc_tests_merge.svh"
  `include "tb_adc_tests_bank.svh"

  task automatic run_test(input string name);
    env_keep_log = 1;
    case (name)
      "adc_smoke": test_adc_smoke();
      "adc_model_smoke": test_adc_model_smoke();
      "adc_model_random": test_adc_model_random();
      "adc_straddle": test_adc_straddle();
      "adc_zero_gap": test_adc_zero_gap();
      "adc_expander_room": test_adc_expander_room();
      "adc_same_end": test_adc_same_end();
      "adc_swap_mid": test_adc_swap_mid();
      "adc_silent_feedline": test_adc_silent_feedline();
      "adc_drain_restart": test_adc_drain_restart();
      "adc_stalled_head": test_adc_stalled_head();
      "adc_stuck_trigger": test_adc_stuck_trigger();
      "adc_far_trigger": test_adc_far_trigger();
      "adc_swap_late": test_adc_swap_late();
      "adc_swap_late_far": test_adc_swap_late_far();
      "adc_swap_effect": test_adc_swap_effect();
      "adc_resync": test_adc_resync();
      "adc_out_of_step": test_adc_out_of_step();
      "adc_stray_clear": test_adc_stray_clear();
      "adc_registers": test_adc_registers();
      "adc_reset_traffic": test_adc_reset_traffic();
      "adc_random": test_adc_random();
      "adc_accuracy": test_adc_accuracy();
      "adc_stats": test_adc_stats();
      "adc_refusals": test_adc_refusals();
      "adc_kernel_256": test_adc_kernel_256();
      "adc_depth_16": test_adc_depth_16();
      "adc_swap_mid_round": test_adc_swap_mid_round();
      "adc_wide_resync": test_adc_wide_resync();
      "adc_resync_wrap": test_adc_resync_wrap();
      "adc_ready_writes": test_adc_ready_writes();
      "adc_restart_order": test_adc_restart_order();
      "adc_stray_count": test_adc_stray_count();
      "adc_drain_busy": test_adc_drain_busy();
      "adc_restart_swap": test_adc_restart_swap();
      "adc_pending_writes": test_adc_pending_writes();
      "adc_merge_flood": test_adc_merge_flood(1'b0);
      "adc_merge_frames": test_adc_merge_flood(1'b1);
      "adc_swap_old_bank": test_adc_swap_old_bank();
      default: env_fail($sformatf("unknown test %s", name));
    endcase
  endtask
