// Unit testbench of the ADC lanes: record joins, parameter flops, lanes, feedback and merge.
module tb_zq_adc_lanes;
  import zq_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function int zqm_gen_channel(
    input longint unsigned seed,
    input int channel,
    input int nstates,
    input real cond,
    output int unsigned words[12]
  );
  import "DPI-C" function int zqm_gen_shot(
    input  int channel,
    output int i,
    output int q,
    output int prepared_state
  );
  import "DPI-C" function int zqm_classify(
    input  int unsigned words[12],
    input  int          i,
    input  int          q,
    output int          leak
  );

  localparam int unsigned Lanes = ZqFeedlines;
  localparam int unsigned Channels = Lanes * ZqTones;
  localparam int unsigned Banks = 2;
  localparam int unsigned EntryToFb = ZqLaneLatency + 1;
  localparam int unsigned ParamLatency = 2;
  localparam int unsigned WindowGapMin = 60;  // shortest window, in cycles
  localparam int unsigned LeadMin = 50;  // descriptor to result
  localparam int unsigned LeadMax = 110;
  localparam int unsigned Urgent = 48;  // cycles before a result when its records must go
  localparam int unsigned AlignGrid = 64;
  localparam int unsigned PairPeriod = 200;  // two windows 60 cycles apart, then a pause
  localparam int unsigned DrainLimit = 20000;

  // DUT
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic active_bank = 1'b0;
  logic rec_valid = 1'b0;
  zq_record_t rec = '0;
  logic [Lanes-1:0] desc_valid = '0;
  zq_window_desc_t [Lanes-1:0] desc = '0;
  logic [Lanes-1:0] res_valid = '0;
  zq_window_result_t [Lanes-1:0] res = '0;
  logic fw_req = 1'b0;
  logic fw_we = 1'b0;
  logic [ZqChannelW-1:0] fw_channel = '0;
  logic [1:0] fw_state = '0;
  logic [ZqParamW-1:0] fw_wdata = '0;
  logic [ZqParamW-1:0] fw_rdata;
  zq_feedback_t [Lanes-1:0] fb;
  logic merged_valid;
  zq_result_t merged;
  logic [Lanes-1:0] enter_valid, enter_bank, enter_overrun;
  logic busy;

  zq_adc_lanes #(
      .Cfg(ZqCfgAdc)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_bank_i  (active_bank),
      .rec_valid_i    (rec_valid),
      .rec_i          (rec),
      .desc_valid_i   (desc_valid),
      .desc_i         (desc),
      .res_valid_i    (res_valid),
      .res_i          (res),
      .fw_req_i       (fw_req),
      .fw_we_i        (fw_we),
      .fw_channel_i   (fw_channel),
      .fw_state_i     (fw_state),
      .fw_wdata_i     (fw_wdata),
      .fw_rdata_o     (fw_rdata),
      .fb_o           (fb),
      .res_valid_o    (merged_valid),
      .res_o          (merged),
      .enter_valid_o  (enter_valid),
      .enter_bank_o   (enter_bank),
      .enter_overrun_o(enter_overrun),
      .busy_o         (busy)
  );

  always #5 clk_i = !clk_i;

  // MODEL STATE
  typedef struct {
    int unsigned desc_cycle;
    int unsigned res_cycle;
    logic [ZqTones-1:0] mask;
    bit bank;
  } window_t;

  typedef struct {
    zq_record_t  rec;
    int unsigned release_cycle;
    int unsigned deadline;
  } pending_t;

  typedef struct {
    int unsigned cycle;
    zq_result_t  res;
  } timed_t;

  typedef struct {
    int unsigned cycle;
    logic [ZqParamW-1:0] data;
  } fw_answer_t;

  typedef struct {
    bit write;
    int unsigned channel;
    int unsigned state;
    logic [ZqParamW-1:0] data;
  } fw_op_t;

  int unsigned model_words[Banks][Channels][12];

  window_t desc_plan[Lanes][$];  // planned, descriptor not yet sent
  window_t res_plan[Lanes][$];  // descriptor sent, result not yet given
  pending_t rec_plan[Lanes][$];  // window records not yet sent by the tagger
  int unsigned last_res_cycle[Lanes];
  int unsigned planned[Lanes];

  zq_record_t join_window[Lanes][$];
  zq_record_t join_overrun[Lanes][$];
  int unsigned join_overrun_arrival[Lanes][$];
  int unsigned burst_left[Lanes];
  zq_window_result_t burst_res[Lanes];
  int unsigned last_burst_end[Lanes];

  timed_t fb_plan[Lanes][$];
  zq_result_t merge_queue[Lanes][$];
  int unsigned occupancy[Lanes];  // entered the lane and not yet out of the merge
  int unsigned last_grant = Lanes - 1;
  bit merge_expect_valid = 1'b0;
  zq_result_t merge_expect;

  fw_op_t fw_ops[$];
  fw_answer_t fw_answers[$];
  bit fw_held_valid = 1'b0;
  logic [ZqParamW-1:0] fw_held;
  int unsigned fw_gap = 0;

  // settings of the running phase
  bit generate_windows = 1'b0;
  int unsigned windows_per_phase = 60;
  int bank_mode = -1;  // -1 both banks, else the only bank used
  bit aligned = 1'b0;
  bit paired = 1'b0;  // aligned pairs of full windows, records sent as early as possible
  int unsigned pair_offset[Lanes] = '{default: 0};
  int overrun_lane = -1;  // -1 any lane
  int unsigned overrun_permille = 150;
  int unsigned idle_permille = 300;
  int unsigned empty_permille = 60;
  bit fw_in_traffic = 1'b0;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned shot = 0;
  int unsigned sent = 0, merged_count = 0, descs_open = 0;
  int unsigned sent_before, merged_before, descs_before;  // at the start of the cycle
  longint unsigned seed;

  // coverage of the cases the test exists for
  int unsigned cov_window_records = 0, cov_overrun_records = 0, cov_empty_windows = 0;
  int unsigned cov_overrun_next_cycle = 0, cov_overrun_behind_burst = 0;
  int unsigned cov_overrun_at_result = 0, cov_four_queues = 0, cov_merge_depth = 0;
  int unsigned cov_fw_reads = 0, cov_fw_reads_in_traffic = 0, cov_fw_back_to_back = 0;
  int unsigned cov_classified = 0;
  int unsigned cov_overrun_held = 0, cov_occupancy = 0, cov_join_full = 0;
  int unsigned window_results_this_cycle;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic bit is_classified(zq_status_e status);
    return !(status inside {ZqStUnmapped, ZqStOverrun});
  endfunction

  function automatic int unsigned gen_slot(bit bank, int unsigned channel);
    return channel + Channels * bank;
  endfunction

  function automatic logic [ZqParamW-1:0] model_entry(bit bank, int unsigned channel,
                                                      int unsigned state);
    return {
      model_words[bank][channel][4*state+3],
      model_words[bank][channel][4*state+2],
      model_words[bank][channel][4*state+1],
      model_words[bank][channel][4*state]
    };
  endfunction

  function automatic int unsigned tones_in(logic [ZqTones-1:0] mask);
    int unsigned n = 0;
    for (int t = 0; t < ZqTones; t++) n += mask[t];
    return n;
  endfunction

  function automatic bit pick_bank();
    if (bank_mode >= 0) return bank_mode[0];
    return 1'($urandom_range(1));
  endfunction

  // EXPECTED CLASSIFICATION
  function automatic zq_result_t classify(zq_record_t r);
    zq_result_t out;
    int unsigned w[12];
    int llr, leak;
    out.rec = r;
    out.llr = '0;
    out.hard = 1'b0;
    out.leak = 1'b0;
    out.erasure = 1'b1;
    if (!is_classified(r.status)) return out;
    cov_classified++;
    for (int n = 0; n < 12; n++) w[n] = model_words[r.bank][r.channel][n];
    llr = zqm_classify(w, int'(r.i), int'(r.q), leak);
    out.llr = zq_llr_t'(llr);
    out.hard = llr < 0;
    out.leak = leak != 0;
    out.erasure = 1'b0;
    return out;
  endfunction

  // STIMULUS
  function automatic zq_record_t random_record(int unsigned f, int unsigned tone, bit bank,
                                               bit overrun);
    zq_record_t  r;
    int unsigned pick = $urandom_range(99);
    r = '0;
    r.i = zq_sample_t'($urandom);
    r.q = zq_sample_t'($urandom);
    r.channel = ZqChannelW'(f * ZqTones + tone);
    r.qubit = ZqQubitW'($urandom);
    r.role = zq_role_e'($urandom_range(1));
    r.position = ZqPosW'($urandom);
    r.round = zq_round_t'($urandom);
    r.final_round = 1'($urandom);
    r.prepared = ZqPrepW'($urandom);
    r.shot = ZqShotW'(shot++);
    r.timestamp = {$urandom, $urandom};
    r.bank = bank;
    r.overrun = overrun;
    r.generation = zq_gen_t'($urandom);
    r.slot = ZqSlotW'($urandom);
    if (overrun) r.status = (pick < 85) ? ZqStOverrun : ZqStUnmapped;
    else if (pick < 60) r.status = ZqStNormal;
    else if (pick < 68) r.status = ZqStDuplicate;
    else if (pick < 76) r.status = ZqStLate;
    else if (pick < 84) r.status = ZqStOutOfRange;
    else if (pick < 92) r.status = ZqStUnmapped;
    else r.status = ZqStExtra;
    return r;
  endfunction

  // The next window of feedline f, planned one ahead of its descriptor.
  function automatic void plan_window(int unsigned f);
    window_t w;
    int unsigned earliest, lead;
    earliest = last_res_cycle[f] + WindowGapMin;
    if (earliest < cycle + LeadMin + 1) earliest = cycle + LeadMin + 1;
    if (paired && planned[f] % 2 == 1) begin
      w.res_cycle = last_res_cycle[f] + WindowGapMin;
    end else if (paired) begin
      if (earliest < cycle + LeadMax + 1) earliest = cycle + LeadMax + 1;
      w.res_cycle = ((earliest - pair_offset[f] + PairPeriod - 1) / PairPeriod) * PairPeriod +
          pair_offset[f];
    end else if (aligned) begin
      w.res_cycle = ((earliest + AlignGrid - 1) / AlignGrid) * AlignGrid;
    end else if ($urandom_range(4) == 0) begin
      w.res_cycle = earliest;
    end else begin
      w.res_cycle = earliest + $urandom_range(90);
    end
    lead = paired ? LeadMax : $urandom_range(LeadMax, LeadMin);
    w.desc_cycle = (w.res_cycle > cycle + lead) ? w.res_cycle - lead : cycle + 1;
    w.bank = pick_bank();
    if (paired) w.mask = '1;
    else if ($urandom_range(999) < empty_permille) w.mask = '0;
    else if ($urandom_range(3) == 0) w.mask = '1;
    else w.mask = ZqTones'($urandom);
    last_res_cycle[f] = w.res_cycle;
    planned[f]++;
    desc_plan[f].push_back(w);
    for (int t = 0; t < ZqTones; t++) begin
      if (w.mask[t]) begin
        rec_plan[f].push_back('{random_record(f, t, w.bank, 1'b0), w.desc_cycle + 2, w.res_cycle - 1
                              });
      end
    end
  endfunction

  function automatic zq_window_result_t window_result(int unsigned f, bit bank);
    zq_window_result_t r;
    int i, q, prepared;
    r.bank = bank;
    for (int t = 0; t < ZqTones; t++) begin
      if ($urandom_range(
              9
          ) != 0 && zqm_gen_shot(
              gen_slot(bank, f * ZqTones + t), i, q, prepared
          ) == 0) begin
        r.tone[t].i = zq_sample_t'(i);
        r.tone[t].q = zq_sample_t'(q);
      end else begin
        r.tone[t].i = zq_sample_t'($urandom);
        r.tone[t].q = zq_sample_t'($urandom);
      end
    end
    return r;
  endfunction

  // Inputs of this cycle, and the join model's view of them.
  task automatic drive_inputs();
    int best;
    int unsigned best_deadline;
    bit urgent;

    desc_valid = '0;
    res_valid = '0;
    rec_valid = 1'b0;
    window_results_this_cycle = 0;

    for (int unsigned f = 0; f < Lanes; f++) begin
      if (generate_windows && desc_plan[f].size() == 0 && planned[f] < windows_per_phase) begin
        plan_window(f);
      end
      if (desc_plan[f].size() != 0 && desc_plan[f][0].desc_cycle == cycle) begin
        window_t w = desc_plan[f].pop_front();
        desc_valid[f] = 1'b1;
        desc[f].records = ZqToneCountW'(tones_in(w.mask));
        desc[f].bank = w.bank;
        res_plan[f].push_back(w);
        descs_open++;
      end
      if (res_plan[f].size() != 0 && res_plan[f][0].res_cycle == cycle) begin
        window_t w = res_plan[f].pop_front();
        int unsigned k = tones_in(w.mask);
        res_valid[f] = 1'b1;
        res[f] = window_result(f, w.bank);
        descs_open--;
        if (join_window[f].size() < k) fail($sformatf("stimulus: feedline %0d result early", f));
        burst_left[f] = k;
        burst_res[f] = res[f];
        last_burst_end[f] = cycle + k;
        cov_empty_windows += (k == 0);
        window_results_this_cycle++;
      end
    end

    // the tagger: urgent window records first, then OVERRUN records, idle cycles or window records
    best = -1;
    best_deadline = 0;
    for (int unsigned f = 0; f < Lanes; f++) begin
      if (rec_plan[f].size() != 0 && rec_plan[f][0].release_cycle <= cycle &&
          (best < 0 || rec_plan[f][0].deadline < best_deadline)) begin
        best = f;
        best_deadline = rec_plan[f][0].deadline;
      end
    end
    urgent = best >= 0 && (paired || best_deadline < cycle + Urgent);
    if (best >= 0 && best_deadline <= cycle) fail("stimulus: window record past its deadline");

    // The expander's credit: at most ZqJoinOverrunDepth OVERRUN records of a feedline are on
    // their way to the lane, the one sent now included.
    if (!urgent && $urandom_range(999) < overrun_permille) begin
      int unsigned f = (overrun_lane < 0) ? $urandom_range(Lanes - 1) : overrun_lane;
      if (join_overrun[f].size() < ZqJoinOverrunDepth) begin
        rec_valid = 1'b1;
        rec = random_record(f, $urandom_range(ZqTones - 1), pick_bank(), 1'b1);
        join_overrun[f].push_back(rec);
        join_overrun_arrival[f].push_back(cycle);
        cov_overrun_at_result += (burst_left[f] != 0 && res_valid[f]);
        cov_join_full += (join_overrun[f].size() == ZqJoinOverrunDepth);
      end
    end
    if (!rec_valid && best >= 0 && (urgent || $urandom_range(999) >= idle_permille)) begin
      pending_t p = rec_plan[best].pop_front();
      rec_valid = 1'b1;
      rec = p.rec;
      join_window[best].push_back(rec);
    end
    sent += rec_valid;

    // firmware: one request every one to four cycles
    fw_req = 1'b0;
    if (fw_gap != 0) begin
      fw_gap--;
    end else if (fw_ops.size() != 0) begin
      fw_op_t op = fw_ops.pop_front();
      bit shadow = !active_bank;
      fw_req = 1'b1;
      fw_we = op.write;
      fw_channel = ZqChannelW'(op.channel);
      fw_state = 2'(op.state);
      fw_wdata = op.write ? op.data : ZqParamW'({$urandom, $urandom, $urandom, $urandom});
      if (op.write) begin
        for (int n = 0; n < 4; n++) begin
          model_words[shadow][op.channel][4*op.state+n] = op.data[32*n+:32];
        end
      end else begin
        cov_fw_back_to_back += (fw_answers.size() != 0);
        fw_answers.push_back('{cycle + ParamLatency, model_entry(shadow, op.channel, op.state)});
        cov_fw_reads_in_traffic += fw_in_traffic;
      end
      fw_gap = $urandom_range(3);
    end
  endtask

  // CHECKS
  // Lane entries of this cycle from the join rules: window records in the cycles after their
  // result, OVERRUN records in the first free cycle after their arrival in which fewer than
  // ZqMergeOverrunLimit records of the lane have entered it and not left the merge.
  task automatic check_entries();
    for (int unsigned f = 0; f < Lanes; f++) begin
      bit expect_valid = 1'b0;
      bit expect_overrun = 1'b0;
      zq_record_t e;
      if (occupancy[f] > cov_occupancy) cov_occupancy = occupancy[f];
      if (occupancy[f] > ZqMergeDepth) begin
        fail($sformatf("lane %0d: %0d records ahead of the merge output", f, occupancy[f]));
      end
      if (burst_left[f] != 0) begin
        expect_valid = 1'b1;
        e = join_window[f].pop_front();
        e.i = burst_res[f].tone[e.channel[ZqToneW-1:0]].i;
        e.q = burst_res[f].tone[e.channel[ZqToneW-1:0]].q;
        burst_left[f]--;
        cov_window_records++;
      end else if (join_overrun[f].size() != 0 && occupancy[f] >= ZqMergeOverrunLimit) begin
        cov_overrun_held++;
      end else if (join_overrun[f].size() != 0) begin
        int unsigned arrival = join_overrun_arrival[f].pop_front();
        expect_valid = 1'b1;
        expect_overrun = 1'b1;
        e = join_overrun[f].pop_front();
        e.i = '0;
        e.q = '0;
        cov_overrun_records++;
        cov_overrun_next_cycle += (arrival + 1 == cycle);
        cov_overrun_behind_burst += (arrival + 1 < cycle && last_burst_end[f] + 1 == cycle);
      end
      if (enter_valid[f] !== expect_valid) begin
        fail($sformatf("lane %0d entry %b, expected %b", f, enter_valid[f], expect_valid));
      end else if (expect_valid && enter_bank[f] !== e.bank) begin
        fail($sformatf("lane %0d entry of bank %b, expected %b", f, enter_bank[f], e.bank));
      end
      if (enter_overrun[f] !== expect_overrun) begin
        fail($sformatf("lane %0d OVERRUN entry %b, expected %b", f, enter_overrun[f], expect_overrun
             ));
      end
      if (expect_valid) begin
        fb_plan[f].push_back('{cycle + EntryToFb, classify(e)});
        occupancy[f]++;
      end
    end
  endtask

  task automatic check_feedback();
    for (int unsigned f = 0; f < Lanes; f++) begin
      if (fb_plan[f].size() != 0 && fb_plan[f][0].cycle == cycle) begin
        zq_result_t x = fb_plan[f].pop_front().res;
        if (fb[f].valid !== 1'b1) begin
          fail($sformatf("fb_o[%0d] missing shot %0d", f, x.rec.shot));
        end else if (fb[f].channel !== x.rec.channel || fb[f].qubit !== x.rec.qubit ||
                     fb[f].round !== x.rec.round || fb[f].shot !== x.rec.shot ||
                     fb[f].timestamp !== x.rec.timestamp || fb[f].status !== x.rec.status ||
                     fb[f].bank !== x.rec.bank || fb[f].llr !== x.llr || fb[f].hard !== x.hard ||
                     fb[f].leak !== x.leak || fb[f].erasure !== x.erasure) begin
          fail($sformatf(
               "fb_o[%0d] %p, expected shot %0d channel %0d llr %0d",
               f,
               fb[f],
               x.rec.shot,
               x.rec.channel,
               x.llr
               ));
        end
        merge_queue[f].push_back(x);
      end else if (fb[f].valid !== 1'b0) begin
        fail($sformatf("fb_o[%0d] valid without a record", f));
      end
    end
  endtask

  // The merge: round robin from the lane after the last grant, one record per cycle, registered.
  task automatic check_merge();
    if (merged_valid !== merge_expect_valid) begin
      fail($sformatf("merged valid %b, expected %b", merged_valid, merge_expect_valid));
    end else if (merge_expect_valid && merged !== merge_expect) begin
      fail($sformatf(
           "merged shot %0d lane %0d, expected shot %0d lane %0d",
           merged.rec.shot,
           merged.rec.channel[ZqToneW+:2],
           merge_expect.rec.shot,
           merge_expect.rec.channel[ZqToneW+:2]
           ));
    end
    merged_count += merge_expect_valid;
    if (merge_expect_valid) occupancy[merge_expect.rec.channel[ZqToneW+:2]]--;
  endtask

  // A record on fb_o is in its merge FIFO in the same cycle.
  task automatic arbitrate();
    int unsigned filled = 0, depth = 0;
    merge_expect_valid = 1'b0;
    for (int unsigned f = 0; f < Lanes; f++) begin
      filled += (merge_queue[f].size() != 0);
      if (merge_queue[f].size() > depth) depth = merge_queue[f].size();
    end
    cov_four_queues += (filled == Lanes);
    if (depth > cov_merge_depth) cov_merge_depth = depth;
    if (depth > ZqMergeDepth) fail($sformatf("stimulus: merge queue of %0d records", depth));
    for (int unsigned step = 1; step <= Lanes; step++) begin
      int unsigned f = (last_grant + step) % Lanes;
      if (!merge_expect_valid && merge_queue[f].size() != 0) begin
        merge_expect_valid = 1'b1;
        merge_expect = merge_queue[f].pop_front();
        last_grant = f;
      end
    end
  endtask

  task automatic check_firmware();
    if (fw_answers.size() != 0 && fw_answers[0].cycle == cycle) begin
      fw_held = fw_answers.pop_front().data;
      fw_held_valid = 1'b1;
      cov_fw_reads++;
    end
    if (fw_held_valid && fw_rdata !== fw_held) begin
      fail($sformatf("fw_rdata_o %h, expected %h", fw_rdata, fw_held));
    end
  endtask

  function automatic int unsigned in_flight();
    int unsigned n = descs_open;
    for (int unsigned f = 0; f < Lanes; f++) n += desc_plan[f].size() + rec_plan[f].size();
    return n + (sent - merged_count);
  endfunction

  // busy_o once the cycle's inputs have settled: high while a record taken before this cycle
  // has not left the merge, low when nothing is taken or open. A record in the merge output
  // register alone is not checked.
  task automatic check_busy();
    int unsigned held = sent_before - merged_count;
    if (held != 0 && busy !== 1'b1) fail($sformatf("busy_o low with %0d records inside", held));
    if (sent == merged_before && descs_before == 0 && desc_valid == '0 && busy !== 1'b0) begin
      fail("busy_o high with nothing inside");
    end
  endtask

  task automatic step();
    @(negedge clk_i);
    cycle++;
    sent_before   = sent;
    merged_before = merged_count;
    descs_before  = descs_open;
    check_entries();
    check_merge();
    check_feedback();
    arbitrate();
    check_firmware();
    drive_inputs();
    #1;
    check_busy();
  endtask

  // FIRMWARE OPERATIONS
  // New mixtures for every channel of one bank, with reads of random entries in between.
  task automatic queue_bank_writes(bit bank, bit with_reads);
    int unsigned w[12];
    for (int unsigned c = 0; c < Channels; c++) begin
      if (zqm_gen_channel(
              seed + 64'(c) + 64'(Channels * bank) + 64'(cycle),
              gen_slot(
                  bank, c
              ),
              2 + $urandom_range(
                  1
              ),
              1.0 + 99.0 * $urandom_range(
                  1000
              ) / 1000.0,
              w
          ) != 0) begin
        fail("reference model refused a channel");
      end
      for (int unsigned s = 0; s < ZqStates; s++) begin
        fw_ops.push_back('{1'b1, c, s, {w[4*s+3], w[4*s+2], w[4*s+1], w[4*s]}});
        if (with_reads && $urandom_range(2) == 0) begin
          fw_ops.push_back('{1'b0, $urandom_range(Channels - 1), $urandom_range(ZqStates - 1), '0});
        end
      end
    end
  endtask

  task automatic queue_bank_reads();
    for (int unsigned c = 0; c < Channels; c++) begin
      for (int unsigned s = 0; s < ZqStates; s++) fw_ops.push_back('{1'b0, c, s, '0});
    end
  endtask

  task automatic run_firmware();
    int unsigned limit = cycle + 4000;
    while ((fw_ops.size() != 0 || fw_answers.size() != 0) && cycle < limit) step();
    if (fw_ops.size() != 0 || fw_answers.size() != 0) fail("firmware operations did not finish");
    // the last request is taken at the edge after the step that drove it
    step();
  endtask

  // PHASES
  task automatic run_phase(string name);
    int unsigned limit;
    for (int unsigned f = 0; f < Lanes; f++) planned[f] = 0;
    generate_windows = 1'b1;
    limit = cycle + windows_per_phase * 400 + DrainLimit;
    while (cycle < limit) begin
      bit done = 1'b1;
      for (int unsigned f = 0; f < Lanes; f++) begin
        done &= planned[f] >= windows_per_phase && desc_plan[f].size() == 0;
      end
      if (done) break;
      step();
    end
    generate_windows = 1'b0;
    overrun_permille = 0;
    while (cycle < limit && (in_flight() != 0 || busy !== 1'b0 || fw_ops.size() != 0)) step();
    if (in_flight() != 0 || busy !== 1'b0) begin
      fail($sformatf("phase %s did not drain: %0d records or windows open", name, in_flight()));
    end
    repeat (4) step();
    $display("tb_zq_adc_lanes: phase %s done at cycle %0d, %0d records sent, %0d merged", name,
             cycle, sent, merged_count);
  endtask

  // Both banks written through the shadow port and read back.
  task automatic write_banks();
    active_bank = 1'b1;
    queue_bank_writes(1'b0, 1'b0);
    run_firmware();
    active_bank = 1'b0;
    queue_bank_writes(1'b1, 1'b0);
    queue_bank_reads();
    run_firmware();
    active_bank = 1'b1;
    queue_bank_reads();
    run_firmware();
    active_bank = 1'b0;
  endtask

  // Reset in mid-traffic: every port quiet in reset, nothing left over after it.
  task automatic reset_in_traffic(int unsigned traffic_cycles);
    for (int unsigned f = 0; f < Lanes; f++) planned[f] = 0;
    generate_windows = 1'b1;
    repeat (traffic_cycles) step();
    if (in_flight() == 0) fail("stimulus: nothing in flight at the reset");
    $display("tb_zq_adc_lanes: reset at cycle %0d with %0d records or windows open", cycle,
             in_flight());

    rst_ni = 1'b0;
    generate_windows = 1'b0;
    overrun_permille = 0;
    for (int unsigned f = 0; f < Lanes; f++) begin
      desc_plan[f].delete();
      res_plan[f].delete();
      rec_plan[f].delete();
      join_window[f].delete();
      join_overrun[f].delete();
      join_overrun_arrival[f].delete();
      fb_plan[f].delete();
      merge_queue[f].delete();
      occupancy[f] = 0;
      burst_left[f] = 0;
      last_res_cycle[f] = cycle;
    end
    last_grant = Lanes - 1;
    merge_expect_valid = 1'b0;
    fw_ops.delete();
    fw_answers.delete();
    fw_held_valid = 1'b0;
    sent = 0;
    merged_count = 0;
    descs_open = 0;
    repeat (3) step();
    rst_ni = 1'b1;
    repeat (2) step();
    write_banks();
  endtask

  initial begin
    if (!$value$plusargs("windows=%d", windows_per_phase)) windows_per_phase = 60;
    seed = {$urandom, $urandom};
    for (int unsigned f = 0; f < Lanes; f++) begin
      last_res_cycle[f] = 0;
      burst_left[f] = 0;
      last_burst_end[f] = 0;
      occupancy[f] = 0;
    end

    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    write_banks();

    // both banks in use, as while a swap is pending
    bank_mode = -1;
    overrun_permille = 150;
    idle_permille = 300;
    run_phase("mixed");

    // the active bank only, with firmware on the shadow bank
    bank_mode = 0;
    fw_in_traffic = 1'b1;
    overrun_permille = 150;
    queue_bank_writes(1'b1, 1'b1);
    run_phase("shadow_bank_1");
    active_bank = 1'b1;
    bank_mode = 1;
    overrun_permille = 150;
    queue_bank_writes(1'b0, 1'b1);
    run_phase("shadow_bank_0");
    fw_in_traffic = 1'b0;

    // results of the four feedlines in the same cycle, flooded with OVERRUN records
    bank_mode = -1;
    aligned = 1'b1;
    overrun_permille = 800;
    idle_permille = 0;
    run_phase("aligned_flood");
    aligned = 1'b0;

    // Lane 0 flooded with OVERRUN records while lanes 1 to 3 send pairs of full windows in the
    // same cycles. Their 48 window records are stored ahead, so the merge takes more records than
    // one a cycle and lane 0 gets one grant in four while the bursts drain. The windows of lane 0
    // end 30 cycles later, when its OVERRUN records are held.
    paired = 1'b1;
    pair_offset[0] = 30;
    overrun_lane = 0;
    overrun_permille = 1000;
    windows_per_phase = 16;
    run_phase("merge_flood");
    paired = 1'b0;
    overrun_lane = -1;
    if (!$value$plusargs("windows=%d", windows_per_phase)) windows_per_phase = 60;

    // sparse traffic with many empty windows
    overrun_permille = 50;
    idle_permille = 800;
    empty_permille = 300;
    run_phase("sparse");

    // reset with records in every unit, then traffic again
    overrun_permille = 300;
    idle_permille = 200;
    empty_permille = 60;
    reset_in_traffic($urandom_range(1500, 500));
    overrun_permille = 150;
    idle_permille = 300;
    run_phase("after_reset");

    // SUMMARY
    $display("tb_zq_adc_lanes: %0d window records, %0d OVERRUN records, %0d empty windows",
             cov_window_records, cov_overrun_records, cov_empty_windows);
    $display("tb_zq_adc_lanes: OVERRUN entries next cycle %0d, right after a burst %0d, arriving",
             cov_overrun_next_cycle, cov_overrun_behind_burst);
    $display("tb_zq_adc_lanes:   with a result %0d; classified %0d", cov_overrun_at_result,
             cov_classified);
    $display("tb_zq_adc_lanes: four merge queues filled %0d cycles, deepest %0d", cov_four_queues,
             cov_merge_depth);
    $display("tb_zq_adc_lanes: OVERRUN records held %0d cycles, occupancy up to %0d, join full %0d",
             cov_overrun_held, cov_occupancy, cov_join_full);
    $display("tb_zq_adc_lanes: firmware reads %0d, in traffic %0d, back to back %0d", cov_fw_reads,
             cov_fw_reads_in_traffic, cov_fw_back_to_back);
    if (sent != merged_count) fail($sformatf("%0d records sent, %0d merged", sent, merged_count));
    if (cov_overrun_next_cycle == 0 || cov_overrun_behind_burst == 0 || cov_overrun_at_result == 0)
      fail("OVERRUN entry cases not all reached");
    if (cov_empty_windows == 0 || cov_four_queues == 0 || cov_merge_depth <= ZqTones)
      fail("window and merge cases not all reached");
    if (cov_overrun_held == 0 || cov_occupancy <= ZqMergeOverrunLimit || cov_join_full == 0)
      fail("merge flood cases not all reached");
    if (cov_fw_reads_in_traffic == 0 || cov_fw_back_to_back == 0)
      fail("firmware cases not all reached");
    if (errors == 0) $display("tb_zq_adc_lanes: PASS");
    else $error("tb_zq_adc_lanes: %0d errors", errors);
    $finish;
  end

endmodule
