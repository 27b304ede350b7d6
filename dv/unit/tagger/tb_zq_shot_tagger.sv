// Unit testbench of the shot tagger and the epoch controller.

module tb_zq_shot_tagger
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgIq
);

  localparam bit Adc = Cfg.build == ZqBuildAdc;
  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned Latency = ZqTaggerLatency;
  localparam int unsigned Slack = 24;
  localparam int unsigned OpenRounds = Cfg.open_rounds;
  localparam int unsigned HeldRounds = Cfg.held_rounds;
  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned Groups = Adc ? ZqFeedlines : 1;
  localparam int unsigned OutOfStepLeads = 16;

  // DUT
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  logic point_valid = 1'b0;
  zq_point_t point = '0;
  zq_entry_info_t info = '0;
  zq_map_entry_t [Channels-1:0] map = '0;
  logic [ZqCountW-1:0] check_count = '0;
  logic [ZqCountW-1:0] data_count = '0;
  logic [ZqTimeoutW-1:0] timeout = ZqTimeoutReset;
  zq_round_t round_start = '0;
  logic restart = 1'b0;
  logic swap_req = 1'b0;
  logic [1:0] force_busy = '0;

  logic active_bank;
  logic swap_pending;
  logic swap_reached;
  zq_round_t r_swap;
  logic swap_done;
  zq_counter_inc_t epoch_inc;
  logic rec_valid;
  zq_record_t rec;
  logic close_valid;
  zq_close_t close;
  logic [255:0] close_mask;
  zq_round_t base;
  logic newest_valid;
  zq_round_t newest_round;
  logic held;
  logic busy;
  logic bank_select_valid;
  logic bank_select;
  logic resync;
  zq_round_t resync_round;
  zq_counter_inc_t tagger_inc;
  logic [1:0] bank_busy;
  logic [ZqFeedlines-1:0] out_of_step_clear = '0;
  logic [ZqFeedlines-1:0] out_of_step_set;

  zq_shot_tagger #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .point_valid_i      (point_valid),
      .point_i            (point),
      .info_i             (info),
      .map_i              (map),
      .check_count_i      (check_count),
      .data_count_i       (data_count),
      .timeout_i          (timeout),
      .round_start_i      (round_start),
      .restart_i          (restart),
      .active_bank_i      (active_bank),
      .swap_pending_i     (swap_pending),
      .swap_reached_i     (swap_reached),
      .r_swap_i           (r_swap),
      .rec_valid_o        (rec_valid),
      .rec_o              (rec),
      .close_valid_o      (close_valid),
      .close_o            (close),
      .close_mask_o       (close_mask),
      .base_o             (base),
      .newest_valid_o     (newest_valid),
      .newest_round_o     (newest_round),
      .held_o             (held),
      .busy_o             (busy),
      .bank_select_valid_o(bank_select_valid),
      .bank_select_o      (bank_select),
      .resync_o           (resync),
      .resync_round_o     (resync_round),
      .out_of_step_clear_i(out_of_step_clear),
      .out_of_step_set_o  (out_of_step_set),
      .counter_inc_o      (tagger_inc)
  );

  zq_epoch #(
      .Cfg(Cfg)
  ) epoch (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .swap_req_i         (swap_req),
      .restart_i          (restart),
      .newest_valid_i     (newest_valid),
      .newest_round_i     (newest_round),
      .base_i             (base),
      .bank_select_valid_i(bank_select_valid),
      .bank_select_i      (bank_select),
      .bank_busy_i        (bank_busy),
      .active_bank_o      (active_bank),
      .swap_pending_o     (swap_pending),
      .swap_reached_o     (swap_reached),
      .r_swap_o           (r_swap),
      .swap_done_o        (swap_done),
      .counter_inc_o      (epoch_inc)
  );

  // The lane reads its bank in the cycle a classified record arrives.
  logic rec_reads;

  assign rec_reads = rec_valid && (rec.status != ZqStUnmapped) && !rec.swap_late;
  assign bank_busy[0] = (rec_reads && !rec.bank) || force_busy[0];
  assign bank_busy[1] = (rec_reads && rec.bank) || force_busy[1];

  always #5 clk_i = ~clk_i;

  // REFERENCE MODEL
  typedef struct {
    bit closed;
    bit kind_known;
    bit kind_final;
    int unsigned count;
    bit [255:0] mask;
    longint opened_at;
  } round_t;

  typedef struct {
    zq_point_t point;
    zq_entry_info_t info;
    longint period;
    int unsigned shot;
  } sent_t;

  typedef struct {
    zq_close_kind_e kind;
    int unsigned round;
    int unsigned last;
    bit final_round;
    int unsigned arrived;
    bit [255:0] mask;
    int unsigned timeouts;
    int unsigned slot;
    int unsigned generation;
  } close_t;

  round_t rounds[int unsigned];
  int unsigned m_base;
  int unsigned m_next;
  bit m_oor_valid[Groups];  // pending out-of-range entry of each channel group
  int unsigned m_oor_round[Groups];
  bit m_skip_pending;
  int unsigned m_skip_first;
  int unsigned m_skip_last;
  int unsigned m_slot_offset;  // slot(r) = (r - m_slot_offset) mod 128
  int unsigned m_generation;
  bit m_resync;  // the record just applied resynchronised
  int unsigned m_stray[ZqFeedlines];  // consecutive stray lead entries of each feedline
  int unsigned out_of_step_sets[ZqFeedlines];
  int unsigned out_of_step_set_wins;  // sets in the cycle of a clear of the same bit

  sent_t sent_q[$];
  longint tq = -1;  // the DUT's time counter in the current cycle
  int unsigned shot_count;
  int errors;
  int checks;

  zq_status_e status_log[$];
  logic bank_log[$];
  int unsigned shot_log[$];
  int unsigned slot_log[$];
  close_t close_log[$];
  longint inc_sum[ZqCounters];
  int unsigned swaps_done;
  int unsigned timer_seen;

  logic prev_active;
  logic prev_pending;
  zq_round_t prev_r_swap;

  // Planned effect of the record seen this cycle, applied after the handover.
  bit plan_valid;
  bit plan_in_range;
  bit plan_near;
  bit plan_lead;
  zq_status_e plan_status;
  longint plan_period;
  zq_record_t plan_rec;

  // Decide-stage values of the last cycle, for the record seen in this one. The status that the
  // rules give an OVERRUN record is not at the ports, and is read from the decide stage only to
  // learn whether a round's timer had expired, as the record status tells for other records.
  zq_status_e rule_seen;
  logic resync_seen;
  zq_round_t resync_round_seen;
  zq_status_e rule_last;
  logic resync_last = 1'b0;
  zq_round_t resync_round_last;

  function automatic int unsigned r16(int unsigned value);
    return value & 32'hFFFF;
  endfunction

  function automatic int rdiff(int unsigned a, int unsigned b);
    logic signed [15:0] d;
    d = 16'(a - b);
    return int'(d);
  endfunction

  function automatic int unsigned slot_of(int unsigned round_number);
    return (round_number - m_slot_offset) & 32'h7F;
  endfunction

  function automatic int unsigned expected_count(bit final_round);
    return final_round ? int'(check_count) + int'(data_count) : int'(check_count);
  endfunction

  function automatic int unsigned position_of(int unsigned channel);
    if (map[channel].role == ZqRoleData)
      return (int'(map[channel].index) + int'(check_count)) & 32'hFF;
    return int'(map[channel].index);
  endfunction

  function automatic zq_status_e judge(bit closed, bit arrived, bit kind_known, bit kind_final,
                                       bit entry_final, bit data);
    bit kind;
    if (closed) return arrived ? ZqStDuplicate : ZqStLate;
    kind = kind_known ? kind_final : entry_final;
    if (!kind && data) return ZqStExtra;
    if (arrived) return ZqStDuplicate;
    return ZqStNormal;
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors <= 40) $error("t=%0d tq=%0d: %s", $time, tq, msg);
  endtask

  task automatic model_reset();
    rounds.delete();
    m_base = 0;
    m_next = 0;
    m_oor_valid = '{default: 0};
    m_skip_pending = 0;
    m_slot_offset = 0;
    m_generation = 0;
    sent_q.delete();
    shot_count = 0;
    plan_valid = 0;
  endtask

  task automatic model_restart(input int unsigned start);
    rounds.delete();
    m_base = start;
    m_next = start;
    m_oor_valid = '{default: 0};
    m_skip_pending = 0;
    m_slot_offset = start;
    if (Adc) m_generation = (m_generation + 1) & 32'hFFF;
  endtask

  // Status that the rules give a record, as the model sees it. A timer close that the DUT reveals
  // in the observed status is taken over. Near tells that the round lies less than the held
  // rounds past the window base, which only a far entry can be while OUT_OF_RANGE.
  task automatic model_status(input zq_record_t r, input longint period, input bit far,
                              input zq_status_e observed, output zq_status_e expected,
                              output bit in_range, output bit near);
    int d;
    int unsigned y;
    int unsigned p;
    bit data;
    zq_status_e open_status;
    zq_status_e closed_status;
    longint age;
    y = int'(r.round);
    p = position_of(int'(r.channel));
    data = map[r.channel].role == ZqRoleData;
    d = rdiff(y, m_base);
    in_range = 0;
    near = d < int'(HeldRounds);
    if (!map[r.channel].enable) begin
      expected = ZqStUnmapped;
    end else if (Adc && far) begin
      expected = ZqStOutOfRange;
    end else if (d < 0) begin
      expected = ZqStLate;
    end else if (d >= int'(HeldRounds)) begin
      expected = ZqStOutOfRange;
    end else if (rdiff(y, m_next) >= 0) begin
      in_range = 1;
      expected = judge(0, 0, 0, 0, r.final_round, data);
    end else begin
      in_range = 1;
      age = period - rounds[y].opened_at;
      if (!rounds[y].closed && age > longint'(timeout) + longint'(Slack)) rounds[y].closed = 1;
      open_status = judge(0, rounds[y].mask[p], rounds[y].kind_known, rounds[y].kind_final,
                          r.final_round, data);
      closed_status = judge(1, rounds[y].mask[p], rounds[y].kind_known, rounds[y].kind_final,
                            r.final_round, data);
      if (rounds[y].closed) begin
        expected = closed_status;
      end else if (age >= longint'(timeout)) begin
        expected = open_status;
        if (observed == closed_status && closed_status != open_status) begin
          timer_seen++;
          rounds[y].closed = 1;
          expected = closed_status;
        end
      end else begin
        expected = open_status;
      end
    end
  endtask

  // Resynchronisation: a lead OUT_OF_RANGE entry pairs with the pending one of its channel group,
  // unless it lies near the window base; any other mapped status clears every pending entry.
  task automatic model_apply(input zq_record_t r, input zq_status_e status, input bit in_range,
                             input bit near, input bit lead, input longint period);
    int unsigned y;
    int unsigned p;
    int unsigned g;
    int step;
    y = int'(r.round);
    p = position_of(int'(r.channel));
    g = Adc ? (int'(r.channel) / ZqTones) % ZqFeedlines : 0;
    m_resync = 0;
    if (!map[r.channel].enable) return;
    if (status == ZqStOutOfRange) begin
      if (!lead) return;
      step = rdiff(y, m_oor_round[g]);
      if (m_oor_valid[g] && !near && (step == 0 || step == 1)) begin
        m_resync = 1;
        if (Adc) m_generation = (m_generation + 1) & 32'hFFF;
        rounds.delete();
        m_skip_pending = 1;
        m_skip_first = m_base;
        m_skip_last = y;
        // The rounds after the skipped range take the slots from the window base on.
        m_slot_offset = (m_slot_offset + y + 1 - m_base) & 32'h7F;
        m_base = r16(y + 1);
        m_next = r16(y + 1);
        m_oor_valid = '{default: 0};
      end else begin
        m_oor_valid[g] = 1;
        m_oor_round[g] = y;
      end
      return;
    end
    m_oor_valid = '{default: 0};
    if (!in_range) return;
    while (rdiff(
        y, m_next
    ) >= 0) begin
      rounds[m_next] = '{
          closed: 0,
          kind_known: 0,
          kind_final: 0,
          count: 0,
          mask: '0,
          opened_at: period
      };
      m_next = r16(m_next + 1);
    end
    foreach (rounds[k]) begin
      if (rdiff(y, k) >= int'(OpenRounds)) rounds[k].closed = 1;
    end
    if (rounds.exists(y) && !rounds[y].closed) begin
      if (!rounds[y].kind_known) begin
        rounds[y].kind_known = 1;
        rounds[y].kind_final = r.final_round;
      end
      if (status == ZqStNormal) begin
        rounds[y].mask[p] = 1;
        rounds[y].count++;
        if (rounds[y].count == expected_count(rounds[y].kind_final)) rounds[y].closed = 1;
      end
    end
  endtask

  task automatic model_close(output int unsigned timeouts);
    close_t c;
    timeouts = 0;
    c.kind = close.kind;
    c.round = int'(close.round);
    c.last = int'(close.last);
    c.final_round = close.final_round;
    c.arrived = int'(close.arrived);
    c.mask = close_mask;
    c.slot = int'(close.slot);
    c.generation = int'(close.generation);
    if (c.generation != m_generation)
      fail($sformatf(
           "%s token of round %0d: generation %0d, model %0d",
           close.kind.name(),
           c.round,
           c.generation,
           m_generation
           ));
    if (close.kind == ZqCloseSkip) begin
      if (c.slot != slot_of(r16(m_skip_last + 1)))
        fail($sformatf(
             "skip token %0d..%0d in slot %0d, model %0d",
             c.round,
             c.last,
             c.slot,
             slot_of(
                 r16(m_skip_last + 1)
             )
             ));
      if (!m_skip_pending) fail($sformatf("skip token %0d..%0d unexpected", c.round, c.last));
      else if (c.round != m_skip_first || c.last != m_skip_last)
        fail($sformatf(
             "skip token %0d..%0d, model %0d..%0d", c.round, c.last, m_skip_first, m_skip_last));
      m_skip_pending = 0;
    end else if (m_skip_pending || m_base == m_next || c.round != m_base) begin
      fail($sformatf("handover of round %0d, model base %0d next %0d", c.round, m_base, m_next));
    end else begin
      round_t r;
      r = rounds[m_base];
      if (!r.closed && tq < r.opened_at + longint'(timeout) + 3)
        fail($sformatf("round %0d handed over before its timeout", c.round));
      if (c.final_round != (r.kind_known && r.kind_final) || c.arrived != r.count ||
          c.mask != r.mask)
        fail($sformatf(
             "round %0d: final %0d arrived %0d mask %h, model %0d %0d %h",
             c.round,
             c.final_round,
             c.arrived,
             c.mask,
             r.kind_known && r.kind_final,
             r.count,
             r.mask
             ));
      if (c.slot != slot_of(m_base))
        fail($sformatf("round %0d in slot %0d, model %0d", c.round, c.slot, slot_of(m_base)));
      timeouts = expected_count(r.kind_known && r.kind_final) - r.count;
      rounds.delete(m_base);
      m_base = r16(m_base + 1);
    end
    c.timeouts = timeouts;
    close_log.push_back(c);
  endtask

  // MONITOR
  always @(posedge clk_i) begin
    zq_counter_inc_t expected_inc;
    zq_status_e expected_status;
    zq_status_e observed;
    bit overrun;
    sent_t s;
    bit lead_seen;
    bit lead_stray;
    int unsigned lead_feedline;
    logic [ZqFeedlines-1:0] expected_set;
    expected_inc = '0;
    lead_seen = 0;
    lead_stray = 0;
    lead_feedline = 0;
    rule_seen = rule_last;
    resync_seen = resync_last;
    resync_round_seen = resync_round_last;
    rule_last = dut.status;
    resync_last = resync;
    resync_round_last = resync_round;
    if (!rst_ni) begin
      if (rec_valid || close_valid) fail("output valid during reset");
      model_reset();
      foreach (m_stray[f]) m_stray[f] = 0;
      tq = -1;
    end else begin
      checks++;
      plan_valid = 0;

      if (rec_valid) begin
        if (sent_q.size() == 0) begin
          fail("record without a point");
        end else begin
          s = sent_q.pop_front();
          if (tq != s.period + longint'(Latency))
            fail($sformatf("record after %0d cycles", tq - s.period));
          if (rec.channel != s.point.channel || rec.round != s.point.round ||
              rec.i != s.point.i || rec.q != s.point.q || rec.final_round != s.point.final_round ||
              rec.prepared != s.point.prepared)
            fail("record fields differ from the point");
          if (rec.qubit != map[s.point.channel].qubit || rec.role != map[s.point.channel].role ||
              (map[s.point.channel].enable && rec.position != 8'(position_of(
                  s.point.channel
              ))))
            fail("record map fields wrong");
          if (rec.shot != s.shot) fail($sformatf("shot %0d, expected %0d", rec.shot, s.shot));
          if (Adc) begin
            if (rec.timestamp != s.info.timestamp)
              fail($sformatf("timestamp %0h, expected %0h", rec.timestamp, s.info.timestamp));
            if (rec.bank != s.info.bank)
              fail($sformatf("round %0d bank %0d, entry's %0d", rec.round, rec.bank, s.info.bank));
          end else begin
            if (longint'(rec.timestamp) != s.period)
              fail($sformatf("timestamp %0d, expected %0d", rec.timestamp, s.period));
            if (rec.bank != bank_for_round(prev_active, prev_pending, prev_r_swap, rec.round))
              fail($sformatf("round %0d bank %0d", rec.round, rec.bank));
            if (rec.status != ZqStUnmapped && !rec.swap_late && !swap_pending &&
                rec.bank != active_bank)
              fail($sformatf("round %0d reads the shadow bank", rec.round));
          end
          if (rec.overrun != (Adc && s.info.overrun))
            fail($sformatf("overrun flag %0d, entry's %0d", rec.overrun, s.info.overrun));
          if (rec.generation != 12'(m_generation))
            fail($sformatf("generation %0d, model %0d", rec.generation, m_generation));
          if (rec.slot != 7'(slot_of(int'(rec.round))))
            fail($sformatf(
                 "round %0d record in slot %0d, model %0d",
                 rec.round,
                 rec.slot,
                 slot_of(
                     int'(rec.round)
                 )
                 ));
          overrun  = Adc && s.info.overrun && map[s.point.channel].enable;
          observed = overrun ? rule_seen : rec.status;
          model_status(rec, s.period, s.info.out_of_range, observed, expected_status, plan_in_range,
                       plan_near);
          plan_lead = !Adc || s.info.lead;
          if (rec.status != (overrun ? ZqStOverrun : expected_status))
            fail($sformatf(
                 "ch %0d round %0d: status %s, expected %s%s",
                 rec.channel,
                 rec.round,
                 rec.status.name(),
                 overrun ? "OVERRUN by the rules " : "",
                 expected_status.name()
                 ));
          if (rec.in_frame != (expected_status == ZqStNormal))
            fail($sformatf(
                 "ch %0d round %0d: frame flag %0d for %s",
                 rec.channel,
                 rec.round,
                 rec.in_frame,
                 expected_status.name()
                 ));
          if (overrun && rule_seen != expected_status)
            fail($sformatf(
                 "ch %0d round %0d: OVERRUN record decided as %s, expected %s",
                 rec.channel,
                 rec.round,
                 rule_seen.name(),
                 expected_status.name()
                 ));
          case (rec.status)
            ZqStDuplicate: expected_inc[ZqCntDuplicate] = 1;
            ZqStLate: expected_inc[ZqCntLate] = 1;
            ZqStOutOfRange: expected_inc[ZqCntOutOfRange] = 1;
            ZqStUnmapped: expected_inc[ZqCntUnmapped] = 1;
            ZqStExtra: expected_inc[ZqCntExtra] = 1;
            ZqStOverrun: expected_inc[ZqCntOverrun] = 1;
            default: ;
          endcase
          status_log.push_back(rec.status);
          bank_log.push_back(rec.bank);
          shot_log.push_back(rec.shot);
          slot_log.push_back(int'(rec.slot));
          // Lead entries count by the status of the rules, OVERRUN or not.
          lead_seen = Adc && s.info.lead;
          lead_stray = expected_status inside {ZqStLate, ZqStOutOfRange};
          lead_feedline = (int'(rec.channel) / ZqTones) % ZqFeedlines;
          plan_valid = 1;
          plan_rec = rec;
          plan_status = expected_status;
          plan_period = s.period;
        end
      end

      if (close_valid) begin
        int unsigned timeouts;
        model_close(timeouts);
        if (close.kind == ZqCloseSkip) begin
          expected_inc[ZqCntResync] = 1;
          expected_inc[ZqCntSkippedRounds] = close.last - close.round + 16'd1;
        end else begin
          expected_inc[ZqCntTimeout] = 16'(timeouts);
        end
      end

      m_resync = 0;
      if (plan_valid)
        model_apply(plan_rec, plan_status, plan_in_range, plan_near, plan_lead, plan_period);
      if (resync_seen != m_resync)
        fail($sformatf("resync output %0d, model %0d", resync_seen, m_resync));
      else if (m_resync && resync_round_seen != plan_rec.round)
        fail($sformatf("resync round %0d, expected %0d", resync_round_seen, plan_rec.round));

      if (tagger_inc != expected_inc) fail("tagger counter increments differ from the model");
      for (int i = 0; i < ZqCounters; i++) inc_sum[i] += longint'(tagger_inc[i]);
      if (epoch_inc[ZqCntSwaps] != 16'(swap_done)) fail("swap counter increment");
      for (int i = 0; i < ZqCounters; i++) begin
        if (i != int'(ZqCntSwaps) && epoch_inc[i] != 0)
          fail("epoch drives a counter it does not own");
      end
      if (swap_done) swaps_done++;

      if (base != 16'(m_base)) fail($sformatf("base %0d, model %0d", base, m_base));
      if (held != (m_base != m_next)) fail("held flag differs from the model");

      // Feedlines out of step: the 16th consecutive stray lead entry sets the bit, in the cycle of
      // its record, and wins over a clear of that cycle.
      expected_set = '0;
      for (int unsigned f = 0; f < ZqFeedlines; f++) begin
        if (lead_seen && lead_stray && lead_feedline == f && m_stray[f] == OutOfStepLeads - 1)
          expected_set[f] = 1'b1;
      end
      if (out_of_step_set != expected_set)
        fail($sformatf("OUT_OF_STEP set %b, model %b", out_of_step_set, expected_set));
      for (int unsigned f = 0; f < ZqFeedlines; f++) begin
        if (expected_set[f]) out_of_step_sets[f]++;
        if (expected_set[f] && out_of_step_clear[f]) out_of_step_set_wins++;
        if (restart) m_stray[f] = 0;
        else if (expected_set[f]) m_stray[f] = OutOfStepLeads;
        else if (out_of_step_clear[f]) m_stray[f] = 0;
        else if (lead_seen && lead_feedline == f)
          m_stray[f] = lead_stray ? ((m_stray[f] < OutOfStepLeads) ? m_stray[f] + 1 : m_stray[f]) : 0;
      end

      if (restart) begin
        model_restart(int'(round_start));
      end
      prev_active  = active_bank;
      prev_pending = swap_pending;
      prev_r_swap  = r_swap;
      tq++;
    end
  end

  // STIMULUS
  task automatic set_channel(input int unsigned channel, input bit enable, input zq_role_e role,
                             input int unsigned index);
    map[channel].enable = enable;
    map[channel].role = role;
    map[channel].index = 8'(index);
    map[channel].qubit = 8'(channel + 100);
    map[channel].reserved = '0;
  endtask

  // Checks on channels 10 to 13, data on 20 and 21, channel 30 disabled.
  task automatic base_map();
    map = '0;
    for (int unsigned c = 0; c < 4; c++) set_channel(10 + c, 1, ZqRoleCheck, c);
    set_channel(20, 1, ZqRoleData, 0);
    set_channel(21, 1, ZqRoleData, 1);
    set_channel(30, 0, ZqRoleCheck, 7);
    check_count = 4;
    data_count  = 2;
  endtask

  // The IQ build ignores the entry information, which is random there. In the ADC build, an entry
  // that joins no round takes a random bank, to show that the bank comes from the entry. An entry
  // of a trigger accepted before the current state takes accepted_bank when that is 0 or 1.
  task automatic send(input int unsigned channel, input int unsigned round_number,
                      input bit final_round = 0, input bit overrun = 0, input bit far = 0,
                      input bit lead = 1, input int accepted_bank = -1);
    sent_t s;
    @(negedge clk_i);
    point_valid = 1'b1;
    info.timestamp = {$urandom, $urandom};
    if (Adc) begin
      info.overrun = overrun;
      info.out_of_range = far;
      info.lead = lead;
      if (accepted_bank >= 0) begin
        info.bank = 1'(accepted_bank);
      end else if (far || !map[channel].enable) begin
        info.bank = 1'($urandom);
      end else begin
        info.bank = bank_for_round(active_bank, swap_pending, r_swap, 16'(round_number));
      end
    end else begin
      info.overrun = 1'($urandom);
      info.out_of_range = 1'($urandom);
      info.lead = 1'($urandom);
      info.bank = 1'($urandom);
    end
    point.i = 16'($urandom);
    point.q = 16'($urandom);
    point.channel = 8'(channel);
    point.round = 16'(round_number);
    point.final_round = final_round;
    point.prepared = 2'($urandom);
    point.reserved = 5'($urandom);
    s.point = point;
    s.info = info;
    s.period = tq;
    s.shot = shot_count;
    shot_count++;
    sent_q.push_back(s);
  endtask

  task automatic idle(input int unsigned cycles = 1);
    repeat (cycles) begin
      @(negedge clk_i);
      point_valid = 1'b0;
    end
  endtask

  task automatic settle();
    idle(Latency + 4);
  endtask

  task automatic drain();
    int unsigned n;
    idle(1);
    n = 0;
    while ((sent_q.size() != 0 || held || m_base != m_next || m_skip_pending || close_valid ||
            busy) && n < DrainLimit) begin
      idle(1);
      n++;
    end
    if (n >= DrainLimit)
      fail($sformatf(
           "window did not drain: %0d points, held %0d, base %0d next %0d",
           sent_q.size(),
           held,
           m_base,
           m_next
           ));
    idle(2);
  endtask

  task automatic do_restart(input int unsigned start);
    drain();
    @(negedge clk_i);
    round_start = 16'(start);
    restart = 1'b1;
    shot_count = 0;
    @(negedge clk_i);
    restart = 1'b0;
  endtask

  task automatic swap_after(input int unsigned cycles);
    fork
      begin
        repeat (cycles) @(negedge clk_i);
        swap_req = 1'b1;
        @(negedge clk_i);
        swap_req = 1'b0;
      end
    join_none
  endtask

  task automatic clear_logs();
    status_log.delete();
    bank_log.delete();
    shot_log.delete();
    slot_log.delete();
    close_log.delete();
    for (int i = 0; i < ZqCounters; i++) inc_sum[i] = 0;
  endtask

  // CHECKS OF HAND-WORKED EXPECTATIONS
  task automatic expect_statuses(input string name, input zq_status_e expected[$]);
    if (status_log.size() != expected.size()) begin
      fail($sformatf("%s: %0d records, expected %0d", name, status_log.size(), expected.size()));
    end
    for (int i = 0; i < expected.size() && i < status_log.size(); i++) begin
      if (status_log[i] != expected[i])
        fail($sformatf(
             "%s: record %0d is %s, expected %s", name, i, status_log[i].name(), expected[i].name()
             ));
    end
    status_log.delete();
  endtask

  task automatic expect_banks(input string name, input logic expected[$]);
    if (bank_log.size() != expected.size()) begin
      fail($sformatf("%s: %0d banks, expected %0d", name, bank_log.size(), expected.size()));
    end
    for (int i = 0; i < expected.size() && i < bank_log.size(); i++) begin
      if (bank_log[i] !== expected[i])
        fail($sformatf(
             "%s: record %0d used bank %0d, expected %0d", name, i, bank_log[i], expected[i]));
    end
    bank_log.delete();
  endtask

  task automatic expect_slots(input string name, input int unsigned expected[$]);
    if (slot_log.size() != expected.size()) begin
      fail($sformatf("%s: %0d slots, expected %0d", name, slot_log.size(), expected.size()));
    end
    for (int i = 0; i < expected.size() && i < slot_log.size(); i++) begin
      if (slot_log[i] != expected[i])
        fail($sformatf("%s: record %0d in slot %0d, expected %0d", name, i, slot_log[i], expected[i]
             ));
    end
    slot_log.delete();
  endtask

  task automatic expect_close(input string name, input int unsigned round_number,
                              input bit final_round, input int unsigned arrived,
                              input logic [255:0] mask, input int unsigned timeouts,
                              input int slot = -1);
    close_t c;
    if (close_log.size() == 0) begin
      fail($sformatf("%s: no handover, expected round %0d", name, round_number));
      return;
    end
    c = close_log.pop_front();
    if (slot >= 0 && c.slot != slot)
      fail($sformatf("%s: round %0d in slot %0d, expected %0d", name, c.round, c.slot, slot));
    if (c.kind != ZqCloseRound || c.round != round_number || c.final_round != final_round ||
        c.arrived != arrived || c.mask != mask || c.timeouts != timeouts)
      fail($sformatf(
           "%s: handover %s %0d final %0d arrived %0d mask %h timeouts %0d, expected round %0d %0d %0d %h %0d",
           name,
           c.kind.name(),
           c.round,
           c.final_round,
           c.arrived,
           c.mask,
           c.timeouts,
           round_number,
           final_round,
           arrived,
           mask,
           timeouts
           ));
  endtask

  task automatic expect_skip(input string name, input int unsigned first, input int unsigned last,
                             input int slot = -1);
    close_t c;
    if (close_log.size() == 0) begin
      fail($sformatf("%s: no skip token", name));
      return;
    end
    c = close_log.pop_front();
    if (slot >= 0 && c.slot != slot)
      fail($sformatf(
           "%s: skip token %0d..%0d in slot %0d, expected %0d", name, c.round, c.last, c.slot, slot
           ));
    if (c.kind != ZqCloseSkip || c.round != first || c.last != last)
      fail($sformatf(
           "%s: token %s %0d..%0d, expected skip %0d..%0d",
           name,
           c.kind.name(),
           c.round,
           c.last,
           first,
           last
           ));
  endtask

  task automatic expect_no_close(input string name);
    if (close_log.size() != 0)
      fail($sformatf(
           "%s: %0d unexpected handovers, first round %0d",
           name,
           close_log.size(),
           close_log[0].round
           ));
    close_log.delete();
  endtask

  task automatic expect_sum(input string name, input zq_counter_e counter, input longint value);
    if (inc_sum[counter] != value)
      fail($sformatf(
           "%s: %s incremented by %0d, expected %0d", name, counter.name(), inc_sum[counter], value
           ));
  endtask

  // DIRECTED TESTS
  task automatic test_rounds();
    clear_logs();
    timeout = 200;

    // Normal completion of round 0
    send(10, 0);
    send(11, 0);
    send(12, 0);
    send(13, 0);
    settle();
    expect_statuses("normal", {ZqStNormal, ZqStNormal, ZqStNormal, ZqStNormal});
    expect_close("normal", 0, 0, 4, 256'hF, 0);
    expect_no_close("normal");

    // Duplicates back to back and spaced, late after completion
    send(10, 1);
    send(10, 1);
    idle(1);
    send(11, 1);
    idle(2);
    send(11, 1);
    send(12, 1);
    send(13, 1);
    settle();
    send(13, 1);
    settle();
    expect_statuses(
        "duplicate", {
        ZqStNormal, ZqStDuplicate, ZqStNormal, ZqStDuplicate, ZqStNormal, ZqStNormal, ZqStLate});
    expect_close("duplicate", 1, 0, 4, 256'hF, 0);
    expect_no_close("duplicate");

    // A completed round held behind an open one
    send(10, 2);
    send(10, 3);
    send(11, 3);
    send(12, 3);
    send(13, 3);
    send(10, 3);
    send(20, 3);
    settle();
    expect_no_close("held");
    send(13, 2);
    send(12, 2);
    send(11, 2);
    settle();
    expect_statuses("held", {
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStDuplicate,
                    ZqStLate,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal
                    });
    expect_close("held", 2, 0, 4, 256'hF, 0);
    expect_close("held", 3, 0, 4, 256'hF, 0);
    expect_no_close("held");

    // Late after a timeout
    send(10, 4);
    idle(300);
    send(11, 4);
    settle();
    expect_statuses("timeout", {ZqStNormal, ZqStLate});
    expect_close("timeout", 4, 0, 1, 256'h1, 3);
    expect_no_close("timeout");

    // Out of range, chain broken by a mapped entry or by a gap of two rounds
    send(10, 37);
    send(11, 5);
    send(12, 37);
    send(13, 39);
    send(30, 40);
    settle();
    expect_statuses("range", {
                    ZqStOutOfRange, ZqStNormal, ZqStOutOfRange, ZqStOutOfRange, ZqStUnmapped});
    expect_no_close("range");

    // Force-close at 16 past the base, then at 31
    send(10, 20);
    send(10, 21);
    settle();
    expect_statuses("force 16", {ZqStNormal, ZqStNormal});
    expect_close("force 16", 5, 0, 1, 256'h2, 3);
    expect_no_close("force 16");
    send(10, 37);
    settle();
    idle(20);
    expect_statuses("force 31", {ZqStNormal});
    for (int unsigned r = 6; r <= 19; r++) expect_close("force 31", r, 0, 0, '0, 4);
    expect_close("force 31", 20, 0, 1, 256'h1, 3);
    expect_close("force 31", 21, 0, 1, 256'h1, 3);
    expect_no_close("force 31");

    // Unmapped, EXTRA and the kind of a round
    send(30, 37);
    send(30, 1000);
    send(20, 37, 0);
    send(21, 37, 1);
    send(20, 36, 0);
    send(11, 36, 1);
    send(20, 35, 1);
    send(21, 35, 0);
    send(10, 35);
    send(11, 35);
    send(12, 35);
    send(13, 35);
    send(20, 34, 1);
    send(10, 34);
    settle();
    expect_statuses("kind", {
                    ZqStUnmapped,
                    ZqStUnmapped,
                    ZqStExtra,
                    ZqStExtra,
                    ZqStExtra,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal
                    });
    expect_no_close("kind");
    drain();
    for (int unsigned r = 22; r <= 33; r++) expect_close("kind", r, 0, 0, '0, 4);
    expect_close("kind", 34, 1, 2, 256'h11, 4);
    expect_close("kind", 35, 1, 6, 256'h3F, 0);
    expect_close("kind", 36, 0, 1, 256'h2, 3);
    expect_close("kind", 37, 0, 1, 256'h1, 3);
    expect_no_close("kind");

    expect_sum("rounds", ZqCntDuplicate, 3);
    expect_sum("rounds", ZqCntLate, 3);
    expect_sum("rounds", ZqCntOutOfRange, 3);
    expect_sum("rounds", ZqCntUnmapped, 3);
    expect_sum("rounds", ZqCntExtra, 3);
    expect_sum("rounds", ZqCntTimeout, 3 + 3 + 14 * 4 + 2 * 3 + 12 * 4 + 4 + 3 + 3);
    expect_sum("rounds", ZqCntResync, 0);
  endtask

  task automatic test_order();
    do_restart(40);
    clear_logs();
    timeout = 500;
    send(10, 42);
    send(11, 42);
    send(12, 42);
    send(13, 42);
    send(13, 41);
    send(12, 41);
    send(10, 41);
    send(20, 40, 1);
    send(11, 41);
    send(12, 40);
    send(21, 40);
    send(10, 40);
    send(11, 40);
    send(13, 40);
    settle();
    expect_close("order", 40, 1, 6, 256'h3F, 0);
    expect_close("order", 41, 0, 4, 256'hF, 0);
    expect_close("order", 42, 0, 4, 256'hF, 0);
    expect_no_close("order");
    status_log.delete();
    bank_log.delete();

    // Masks with gaps, closed by timeout
    send(12, 43);
    send(21, 44, 1);
    send(11, 44);
    drain();
    expect_close("masks", 43, 0, 1, 256'h4, 3);
    expect_close("masks", 44, 1, 2, 256'h22, 4);
    expect_no_close("masks");
    expect_statuses("masks", {ZqStNormal, ZqStNormal, ZqStNormal});
  endtask

  task automatic wait_period(input longint period);
    while (tq < period - 1) idle(1);
  endtask

  task automatic test_timer();
    longint opened;
    do_restart(900);
    clear_logs();
    timeout = 100;

    // An entry accepted TIMEOUT - 1 cycles after the opening finds the round open
    send(10, 900);
    opened = tq;
    wait_period(opened + 99);
    send(11, 900);

    // The last of 16 rounds opened together is closed TIMEOUT + 25 cycles later
    send(10, 916);
    opened = tq;
    wait_period(opened + 125);
    send(11, 916);
    settle();
    expect_statuses("timer", {ZqStNormal, ZqStNormal, ZqStNormal, ZqStLate});
    drain();
    expect_close("timer", 900, 0, 2, 256'h3, 2);
    for (int unsigned r = 901; r <= 915; r++) expect_close("timer", r, 0, 0, '0, 4);
    expect_close("timer", 916, 0, 1, 256'h1, 3);
    expect_no_close("timer");
  endtask

  task automatic test_resync();
    do_restart(100);
    clear_logs();
    timeout = 1000;

    // A jump of 40 rounds
    send(10, 100);
    send(10, 101);
    send(11, 140);
    send(30, 500);
    send(12, 140);
    send(10, 141);
    send(10, 140);
    settle();
    expect_statuses(
        "resync 40", {
        ZqStNormal, ZqStNormal, ZqStOutOfRange, ZqStUnmapped, ZqStOutOfRange, ZqStNormal, ZqStLate
        });
    expect_slots("resync 40", {0, 1, 40, 16, 40, 0, 127});
    expect_skip("resync 40", 100, 140, 0);
    expect_no_close("resync 40");
    expect_sum("resync 40", ZqCntResync, 1);
    expect_sum("resync 40", ZqCntSkippedRounds, 41);

    // Second entry one round later
    send(10, 200);
    send(11, 201);
    settle();
    expect_statuses("resync next", {ZqStOutOfRange, ZqStOutOfRange});
    expect_slots("resync next", {59, 60});
    expect_skip("resync next", 141, 201, 0);
    expect_no_close("resync next");

    // A LATE entry breaks the chain
    send(10, 300);
    send(10, 150);
    send(10, 300);
    send(11, 301);
    settle();
    expect_statuses("resync chain", {ZqStOutOfRange, ZqStLate, ZqStOutOfRange, ZqStOutOfRange});
    expect_slots("resync chain", {98, 76, 98, 99});
    expect_skip("resync chain", 202, 301, 0);
    expect_no_close("resync chain");

    // Resync right behind a completed round
    send(10, 302);
    send(11, 302);
    send(12, 302);
    send(13, 302);
    send(10, 400);
    send(10, 400);
    send(10, 401);
    settle();
    expect_statuses(
        "resync handover", {
        ZqStNormal, ZqStNormal, ZqStNormal, ZqStNormal, ZqStOutOfRange, ZqStOutOfRange, ZqStNormal
        });
    expect_slots("resync handover", {0, 0, 0, 0, 98, 98, 1});
    expect_close("resync handover", 302, 0, 4, 256'hF, 0, 0);
    expect_skip("resync handover", 303, 400, 1);
    expect_no_close("resync handover");
    expect_sum("resync", ZqCntResync, 4);
    expect_sum("resync", ZqCntSkippedRounds, 41 + 61 + 100 + 98);
    drain();
    expect_close("resync drain", 401, 0, 1, 256'h1, 3, 1);

    // The top of the window, then one past it once the force-closed rounds have left
    send(10, 442);
    send(11, 433);
    send(12, 434);
    idle(1);
    send(13, 435);
    settle();
    expect_statuses("resync top", {ZqStOutOfRange, ZqStNormal, ZqStOutOfRange, ZqStNormal});
    expect_slots("resync top", {42, 33, 34, 35});
    expect_sum("resync top", ZqCntResync, 4);
    drain();
    expect_close("resync top", 402, 0, 0, '0, 4, 2);
    close_log.delete();
  endtask

  task automatic swap_case(input string name, input int unsigned start, input int unsigned delay,
                           input int unsigned r_swap_expected, input logic banks[$]);
    logic old_bank;
    do_restart(start);
    clear_logs();
    timeout  = 1000;
    old_bank = active_bank;
    send(10, start);
    idle(3);
    swap_after(delay);
    send(10, start + 1);
    send(11, start + 1);
    send(12, start + 1);
    send(13, start + 1);
    send(11, start);
    if (!swap_pending || r_swap != 16'(r_swap_expected))
      fail($sformatf(
           "%s: pending %0d R_swap %0d, expected 1 and %0d",
           name,
           swap_pending,
           r_swap,
           r_swap_expected
           ));
    send(12, start);
    send(13, start);
    settle();
    expect_statuses(name, {
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal
                    });
    for (int i = 0; i < banks.size(); i++) banks[i] = banks[i] ^ old_bank;
    expect_banks(name, banks);
    expect_close(name, start, 0, 4, 256'hF, 0);
    expect_close(name, start + 1, 0, 4, 256'hF, 0);
    if (swap_pending || active_bank == old_bank) fail($sformatf("%s: swap did not complete", name));
  endtask

  task automatic test_swap();
    int unsigned swaps_before;
    logic old_bank;

    // Request before, at and after the cycle the first entry of a round opens it
    swaps_before = swaps_done;
    swap_case("swap before", 100, 2, 101, {1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0});
    swap_case("swap at", 200, 3, 202, {1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0});
    swap_case("swap after", 300, 4, 302, {1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0});
    if (swaps_done != swaps_before + 3) fail("swap cases: swap count");

    // A late record choosing the old bank as the window passes R_swap
    do_restart(400);
    clear_logs();
    old_bank = active_bank;
    send(10, 400);
    idle(3);
    swap_after(0);
    idle(2);
    send(11, 400);
    send(12, 400);
    send(13, 400);
    idle(1);
    send(13, 400);
    settle();
    expect_statuses("swap edge", {ZqStNormal, ZqStNormal, ZqStNormal, ZqStNormal, ZqStLate});
    expect_banks("swap edge", {old_bank, old_bank, old_bank, old_bank, old_bank});
    expect_close("swap edge", 400, 0, 4, 256'hF, 0);
    if (swap_pending || active_bank == old_bank) fail("swap edge: swap did not complete");

    // Swap after the last round of a run, then restart
    do_restart(500);
    clear_logs();
    send(10, 500);
    send(11, 500);
    send(12, 500);
    send(13, 500);
    settle();
    old_bank = active_bank;
    @(negedge clk_i);
    swap_req = 1'b1;
    @(negedge clk_i);
    swap_req = 1'b0;
    if (r_swap != 16'd501) fail($sformatf("swap after run: R_swap %0d, expected 501", r_swap));
    idle(2);
    if (swap_pending || active_bank == old_bank) fail("swap after run: swap did not complete");
    do_restart(600);
    old_bank = active_bank;
    @(negedge clk_i);
    swap_req = 1'b1;
    @(negedge clk_i);
    swap_req = 1'b0;
    if (swap_pending || r_swap != 16'd600)
      fail($sformatf("swap at restart: pending %0d R_swap %0d", swap_pending, r_swap));
    idle(1);
    if (active_bank == old_bank) fail("swap with no round opened did not complete at once");

    // Restart completes a swap that the old bank holds off
    old_bank = active_bank;
    force_busy[old_bank] = 1'b1;
    @(negedge clk_i);
    swap_req = 1'b1;
    @(negedge clk_i);
    swap_req = 1'b0;
    idle(5);
    if (!swap_pending || active_bank != old_bank) fail("busy old bank: swap not held off");
    swaps_before = swaps_done;
    do_restart(700);
    idle(1);
    force_busy = '0;
    if (swap_pending || active_bank == old_bank) fail("restart did not complete the swap");
    if (swaps_done != swaps_before + 1) fail("restart: swap count");
    status_log.delete();
    bank_log.delete();
    close_log.delete();

    // Records on a disabled channel read no bank and hold no swap
    swap_beside_unmapped("swap unmapped", 800, 0);
    swap_beside_unmapped("swap late", 900, 30);
  endtask

  // Round start is completed, then disabled channel 30 sends round start on
  // every clock with a swap requested ten records in. With late set, the
  // stream opens with that many LATE records of round start, which may hold
  // the swap until they have left the tagger.
  task automatic swap_beside_unmapped(input string name, input int unsigned start,
                                      input int unsigned late);
    logic old_bank;
    int unsigned swaps_before;
    int unsigned tail;
    zq_status_e expected[$];

    do_restart(start);
    clear_logs();
    timeout = 1000;
    for (int unsigned c = 0; c < 4; c++) begin
      send(10 + c, start);
      expected.push_back(ZqStNormal);
    end
    settle();
    old_bank = active_bank;
    swaps_before = swaps_done;

    for (int unsigned i = 0; i < 10; i++) begin
      send(late > 0 ? 10 : 30, start);
      expected.push_back(late > 0 ? ZqStLate : ZqStUnmapped);
    end
    swap_after(0);
    for (int unsigned i = 10; i < late; i++) begin
      send(10, start);
      expected.push_back(ZqStLate);
    end
    tail = (late > 0 ? Latency : 0) + 3;
    for (int unsigned i = 0; i < tail; i++) begin
      send(30, start);
      expected.push_back(ZqStUnmapped);
    end
    if (swap_pending || active_bank == old_bank || r_swap != 16'(start + 1))
      fail($sformatf(
           "%s: pending %0d bank %0d R_swap %0d, %0d records after the request or the last LATE one",
           name,
           swap_pending,
           active_bank,
           r_swap,
           tail
           ));

    for (int unsigned i = 0; i < 20; i++) begin
      send(30, start);
      expected.push_back(ZqStUnmapped);
    end
    for (int unsigned c = 0; c < 4; c++) begin
      send(10 + c, start + 1);
      expected.push_back(ZqStNormal);
    end
    settle();
    if (bank_log.size() == expected.size()) begin
      for (int i = 0; i < 4; i++) begin
        if (bank_log[i] != old_bank) fail($sformatf("%s: round %0d on the new bank", name, start));
        if (bank_log[expected.size()-1-i] == old_bank)
          fail($sformatf("%s: round %0d on the old bank", name, start + 1));
      end
    end
    bank_log.delete();
    expect_statuses(name, expected);
    expect_close(name, start, 0, 4, 256'hF, 0);
    expect_close(name, start + 1, 0, 4, 256'hF, 0);
    expect_no_close(name);
    if (swaps_done != swaps_before + 1)
      fail($sformatf("%s: %0d swaps completed", name, swaps_done - swaps_before));
  endtask

  // ADC build: OVERRUN entries, far entries and generations
  task automatic test_adc();
    int unsigned first_generation;
    do_restart(1000);
    clear_logs();
    first_generation = m_generation;
    timeout = 1000;

    // An OVERRUN entry fills its position where it would be NORMAL, and counts only as OVERRUN
    send(10, 1000, 0, 1);
    send(11, 1000);
    send(12, 1000);
    send(13, 1000);
    settle();
    expect_statuses("overrun", {ZqStOverrun, ZqStNormal, ZqStNormal, ZqStNormal});
    expect_close("overrun", 1000, 0, 4, 256'hF, 0);
    send(10, 1001);
    send(10, 1001, 0, 1);
    send(30, 1001, 0, 1);
    settle();
    expect_statuses("overrun duplicate", {ZqStNormal, ZqStOverrun, ZqStUnmapped});
    expect_no_close("overrun duplicate");
    expect_sum("overrun", ZqCntOverrun, 2);
    expect_sum("overrun", ZqCntDuplicate, 0);
    expect_sum("overrun", ZqCntUnmapped, 1);

    // A far entry inside the window marks nothing
    send(11, 1001, 0, 0, 1);
    send(11, 1001);
    send(12, 1001);
    send(13, 1001);
    settle();
    expect_statuses("far", {ZqStOutOfRange, ZqStNormal, ZqStNormal, ZqStNormal});
    expect_close("far", 1001, 0, 4, 256'hF, 0);
    expect_no_close("far");

    // An OVERRUN far entry starts a resynchronisation, a far entry completes it
    send(10, 1040, 0, 1, 1);
    send(11, 1041, 0, 0, 1);
    settle();
    expect_statuses("far resync", {ZqStOverrun, ZqStOutOfRange});
    expect_skip("far resync", 1002, 1041);
    expect_no_close("far resync");

    // Far entries behind the window base or inside the window cannot complete a pair, one 32
    // past the base can
    send(10, 1041, 0, 0, 1);
    send(11, 1041, 0, 0, 1);
    send(12, 1042, 0, 0, 1);
    send(13, 1043, 0, 0, 1);
    send(10, 1080, 0, 0, 1);
    send(11, 1081, 0, 0, 1);
    settle();
    expect_statuses("far behind", {
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange
                    });
    expect_skip("far behind", 1042, 1081);
    expect_no_close("far behind");

    // A round of the new generation, then a resynchronisation by distance
    send(10, 1082);
    send(11, 1082);
    send(12, 1082);
    send(13, 1082);
    send(10, 1140);
    send(11, 1141);
    settle();
    expect_statuses("generation", {
                    ZqStNormal, ZqStNormal, ZqStNormal, ZqStNormal, ZqStOutOfRange, ZqStOutOfRange
                    });
    expect_close("generation", 1082, 0, 4, 256'hF, 0);
    expect_skip("generation", 1083, 1141);
    expect_no_close("generation");

    // A resynchronisation in the cycle of a handover: that round keeps the old generation
    send(10, 1142);
    send(10, 1156);
    send(10, 1172);
    send(11, 1240);
    send(11, 1240);
    settle();
    expect_statuses("handover generation", {
                    ZqStNormal, ZqStNormal, ZqStNormal, ZqStOutOfRange, ZqStOutOfRange});
    expect_close("handover generation", 1142, 0, 1, 256'h1, 3);
    expect_close("handover generation", 1143, 0, 0, '0, 4);
    expect_skip("handover generation", 1144, 1240);
    expect_no_close("handover generation");
    drain();
    expect_sum("adc", ZqCntOverrun, 3);
    expect_sum("adc", ZqCntOutOfRange, 12);
    expect_sum("adc", ZqCntResync, 4);
    if (m_generation != ((first_generation + 4) & 32'hFFF))
      fail($sformatf("adc: model generation %0d, expected %0d", m_generation, first_generation + 4
           ));
    close_log.delete();
  endtask

  // ADC build: an OVERRUN trigger on feedline 1, LATE when it was accepted before a swap request,
  // is tagged after a resynchronisation has put its round 32,634 rounds past R_swap. Its entries
  // keep the bank that was active at its acceptance.
  task automatic test_adc_swap();
    logic old_bank;
    logic new_bank;
    int unsigned early_round;
    do_restart(610);
    clear_logs();
    timeout = 1000;
    old_bank = active_bank;
    new_bank = !old_bank;
    early_round = r16(610 - 32700);

    // Round 610 in flight, then a far pair of round 810
    send(10, 610);
    send(11, 810, 0, 0, 1);
    send(11, 810, 0, 0, 1);
    settle();
    expect_statuses("adc swap resync", {ZqStNormal, ZqStOutOfRange, ZqStOutOfRange});
    expect_skip("adc swap resync", 610, 810);
    expect_no_close("adc swap resync");
    bank_log.delete();

    // Round 811 holds the round condition off while the request takes effect.
    send(10, 811);
    idle(3);
    swap_after(0);
    idle(3);
    if (!swap_pending || r_swap != 16'd812)
      fail($sformatf("adc swap: pending %0d R_swap %0d, expected 1 and 812", swap_pending, r_swap));

    // The early trigger, then round 811 completed and a trigger of round 812 accepted now
    send(10, early_round, 0, 1, 0, 1, old_bank);
    for (int unsigned c = 11; c <= 13; c++) send(c, early_round, 0, 1, 0, 0, old_bank);
    for (int unsigned c = 11; c <= 13; c++) send(c, 811);
    send(10, 812);
    drain();
    expect_statuses("adc swap", {
                    ZqStNormal,
                    ZqStOverrun,
                    ZqStOverrun,
                    ZqStOverrun,
                    ZqStOverrun,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal
                    });
    expect_banks(
        "adc swap", {
        old_bank, old_bank, old_bank, old_bank, old_bank, old_bank, old_bank, old_bank, new_bank});
    expect_close("adc swap", 811, 0, 4, 256'hF, 0);
    expect_close("adc swap", 812, 0, 1, 256'h1, 3);
    expect_no_close("adc swap");
    if (swap_pending || active_bank == old_bank) fail("adc swap: swap did not complete");
  endtask

  // ADC build: the count of stray lead entries behind OUT_OF_STEP. The monitor checks every set
  // against its own count, and this case checks how many sets fall where.
  task automatic expect_sets(input string name, input int unsigned expected[ZqFeedlines]);
    settle();
    for (int unsigned f = 0; f < ZqFeedlines; f++) begin
      if (out_of_step_sets[f] != expected[f])
        fail($sformatf(
             "%s: feedline %0d set %0d times, expected %0d",
             name,
             f,
             out_of_step_sets[f],
             expected[f]
             ));
    end
  endtask

  // Stray lead entries of feedline 0: LATE, far, and OVERRUN with LATE by the rules.
  task automatic send_strays(input int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      unique case (n % 3)
        0: send(0, 90);
        1: send(0, 100, 0, 0, 1);
        default: send(0, 91, 0, 1);
      endcase
    end
  endtask

  task automatic test_adc_out_of_step();
    feedline_map();
    do_restart(100);
    clear_logs();
    timeout = 300;
    foreach (out_of_step_sets[f]) out_of_step_sets[f] = 0;
    out_of_step_set_wins = 0;

    // 15 stray lead entries, with entries that are not leads and other feedlines in between
    send_strays(10);
    send(1, 100, 0, 0, 0, 0);
    send(1, 90, 0, 0, 0, 0);
    send(8, 100);
    send(9, 90, 0, 0, 0, 0);
    send_strays(5);
    expect_sets("15 strays", '{0, 0, 0, 0});

    // The 16th sets the bit, and further strays keep the count at 16
    send_strays(1);
    expect_sets("16 strays", '{1, 0, 0, 0});
    send_strays(20);
    expect_sets("36 strays", '{1, 0, 0, 0});

    // A NORMAL lead entry sets the count to 0
    send(0, 101);
    send_strays(15);
    send(0, 101, 0, 0, 0, 1);
    send_strays(15);
    expect_sets("duplicate lead", '{1, 0, 0, 0});

    // A restart sets every count to 0
    do_restart(100);
    send_strays(15);
    expect_sets("restart", '{1, 0, 0, 0});
    send_strays(1);
    expect_sets("after restart", '{2, 0, 0, 0});

    // A clear sets the count to 0
    @(negedge clk_i);
    point_valid = 1'b0;
    out_of_step_clear = 4'b0001;
    @(negedge clk_i);
    out_of_step_clear = '0;
    send_strays(15);
    expect_sets("clear", '{2, 0, 0, 0});

    // A set and a clear in one cycle: the set wins and the count stays at 16. The record of an
    // entry leaves the tagger three cycles after its point.
    send_strays(1);
    idle(2);
    @(negedge clk_i);
    out_of_step_clear = 4'b0001;
    @(negedge clk_i);
    out_of_step_clear = '0;
    expect_sets("set and clear", '{3, 0, 0, 0});
    if (out_of_step_set_wins != 1) fail("set and clear: no set in the cycle of the clear");
    send_strays(16);
    expect_sets("after set and clear", '{3, 0, 0, 0});

    // Feedline 1 alone, interleaved with the in-step feedline 0
    for (int unsigned n = 0; n < OutOfStepLeads; n++) begin
      send(8, 90);
      send(0, 100);
    end
    expect_sets("feedline 1", '{3, 1, 0, 0});
    drain();
    close_log.delete();
  endtask

  // Checks 0 and 1 of every feedline, channel 2 disabled.
  task automatic feedline_map();
    map = '0;
    for (int unsigned f = 0; f < ZqFeedlines; f++) begin
      set_channel(ZqTones * f, 1, ZqRoleCheck, 2 * f);
      set_channel(ZqTones * f + 1, 1, ZqRoleCheck, 2 * f + 1);
    end
    set_channel(2, 0, ZqRoleCheck, 7);
    check_count = 8;
    data_count  = 0;
  endtask

  // ADC build: pairs of lead entries per feedline. Each trigger here has tones 0 and 1, the first
  // its lead entry, and the entries of feedlines that send together alternate as the expander
  // grants them.
  task automatic test_adc_resync();
    feedline_map();

    // A single far trigger does not resynchronise
    do_restart(100);
    clear_logs();
    timeout = 300;
    send(0, 500, 0, 0, 1, 1);
    send(1, 500, 0, 0, 1, 0);
    send(8, 100);
    settle();
    expect_statuses("single far", {ZqStOutOfRange, ZqStOutOfRange, ZqStNormal});
    expect_no_close("single far");
    expect_sum("single far", ZqCntResync, 0);

    // Feedlines 0 and 1 resume together at 500 and 600: 501 resynchronises first, then 602
    // of feedline 1, which leaves feedline 0 behind the window base
    do_restart(100);
    clear_logs();
    send(0, 500, 0, 0, 1, 1);
    send(8, 600, 0, 0, 1, 1);
    send(1, 500, 0, 0, 1, 0);
    send(9, 600, 0, 0, 1, 0);
    send(0, 501, 0, 0, 1, 1);
    send(8, 601, 0, 0, 1, 1);
    send(1, 501, 0, 0, 1, 0);
    send(9, 601, 0, 0, 1, 0);
    send(8, 602, 0, 0, 1, 1);
    send(0, 502, 0, 0, 0, 1);
    send(1, 502, 0, 0, 0, 0);
    settle();
    expect_statuses("resume 500 600", {
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStLate,
                    ZqStLate
                    });
    expect_skip("resume 500 600", 100, 501);
    expect_skip("resume 500 600", 502, 602);
    expect_no_close("resume 500 600");
    expect_sum("resume 500 600", ZqCntResync, 2);

    // Feedlines 0 and 1 resume together at 500 and 502: 501 wins, and the far entry of 503
    // lies inside the new window, so both feedlines join from their next trigger
    do_restart(100);
    clear_logs();
    send(0, 500, 0, 0, 1, 1);
    send(8, 502, 0, 0, 1, 1);
    send(1, 500, 0, 0, 1, 0);
    send(9, 502, 0, 0, 1, 0);
    send(0, 501, 0, 0, 1, 1);
    send(8, 503, 0, 0, 1, 1);
    send(1, 501, 0, 0, 1, 0);
    send(9, 503, 0, 0, 1, 0);
    send(0, 502, 0, 0, 0, 1);
    send(8, 504, 0, 0, 0, 1);
    send(1, 502, 0, 0, 0, 0);
    send(9, 504, 0, 0, 0, 0);
    settle();
    expect_statuses("resume 500 502", {
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStOutOfRange,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal
                    });
    expect_skip("resume 500 502", 100, 501);
    expect_no_close("resume 500 502");
    drain();
    expect_close("resume 500 502", 502, 0, 2, 256'h3, 6);
    expect_close("resume 500 502", 503, 0, 0, '0, 8);
    expect_close("resume 500 502", 504, 0, 2, 256'hC, 6);
    expect_sum("resume 500 502", ZqCntResync, 1);

    // All four feedlines resume together at 700
    do_restart(100);
    clear_logs();
    for (int unsigned f = 0; f < ZqFeedlines; f++) send(ZqTones * f, 700, 0, 0, 1, 1);
    for (int unsigned f = 0; f < ZqFeedlines; f++) send(ZqTones * f + 1, 700, 0, 0, 1, 0);
    for (int unsigned f = 0; f < ZqFeedlines; f++) send(ZqTones * f, 701, 0, 0, 1, 1);
    for (int unsigned f = 0; f < ZqFeedlines; f++) send(ZqTones * f + 1, 701, 0, 0, 1, 0);
    for (int unsigned f = 0; f < ZqFeedlines; f++) send(ZqTones * f, 702, 0, 0, 0, 1);
    for (int unsigned f = 0; f < ZqFeedlines; f++) send(ZqTones * f + 1, 702, 0, 0, 0, 0);
    settle();
    for (int i = 0; i < 16; i++) begin
      if (status_log.size() != 0 && status_log[0] == ZqStOutOfRange) void'(status_log.pop_front());
    end
    expect_statuses("resume four", {
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal,
                    ZqStNormal
                    });
    expect_skip("resume four", 100, 701);
    expect_close("resume four", 702, 0, 8, 256'hFF, 0);
    expect_no_close("resume four");
    expect_sum("resume four", ZqCntOutOfRange, 16);

    // A LATE entry clears the pending entries, an UNMAPPED lead changes nothing
    do_restart(100);
    clear_logs();
    send(8, 100);
    send(0, 400, 0, 0, 1, 1);
    send(9, 50);
    send(0, 401, 0, 0, 1, 1);
    send(2, 401, 0, 0, 1, 1);
    send(0, 402, 0, 0, 1, 1);
    settle();
    expect_statuses(
        "late clears", {
        ZqStNormal, ZqStOutOfRange, ZqStLate, ZqStOutOfRange, ZqStUnmapped, ZqStOutOfRange});
    expect_skip("late clears", 100, 402);
    expect_no_close("late clears");

    // Far entries inside the window cannot complete a pair, an entry 32 past the base can
    do_restart(100);
    clear_logs();
    send(8, 100);
    send(0, 120, 0, 0, 1, 1);
    send(0, 121, 0, 0, 1, 1);
    send(0, 160);
    send(1, 161);
    settle();
    expect_statuses("far inside", {
                    ZqStNormal, ZqStOutOfRange, ZqStOutOfRange, ZqStOutOfRange, ZqStOutOfRange});
    expect_skip("far inside", 100, 161);
    expect_no_close("far inside");
    drain();
    close_log.delete();
  endtask

  task automatic test_restart();
    do_restart('hFFF0);
    clear_logs();
    timeout = 1000;
    send(10, 'hFFEF);
    send(10, 'h0010);
    send(10, 'hFFF0);
    send(11, 'h0005);
    send(12, 'h0005);
    settle();
    idle(8);
    expect_statuses("restart", {ZqStLate, ZqStOutOfRange, ZqStNormal, ZqStNormal, ZqStNormal});
    if (shot_log.size() != 5 || shot_log[0] != 0 || shot_log[4] != 4) fail("restart: shot tags");
    expect_slots("restart", {127, 32, 0, 21, 21});
    expect_close("restart", 'hFFF0, 0, 1, 256'h1, 3, 0);
    for (int unsigned r = 'hFFF1; r <= 'hFFF5; r++)
      expect_close("restart", r, 0, 0, '0, 4, r - 'hFFF0);
    expect_no_close("restart");
    drain();
    close_log.delete();
  endtask

  task automatic test_reset();
    longint first;
    clear_logs();
    timeout = 100;
    for (int i = 0; i < 20; i++) send(10 + i % 4, m_base + i / 4);
    @(negedge clk_i);
    point_valid = 1'b0;
    rst_ni = 1'b0;
    idle(5);
    rst_ni = 1'b1;
    idle(3);
    first = tq;
    clear_logs();
    send(10, 0);
    send(11, 0);
    settle();
    expect_statuses("reset", {ZqStNormal, ZqStNormal});
    expect_slots("reset", {0, 0});
    if (shot_log.size() != 2 || shot_log[0] != 0) fail("reset: shot tags not restarted");
    if (first != 2) fail($sformatf("reset: time counter at %0d three cycles after release", first));
    drain();
    expect_close("reset", 0, 0, 2, 256'h3, 2);
  endtask

  // A narrow time counter wraps and carries within the test.
  localparam int unsigned NarrowW = 8;
  logic [NarrowW-1:0] narrow_count;
  logic [NarrowW-1:0] narrow_expected;

  zq_time_counter #(
      .Width(NarrowW)
  ) narrow_counter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .count_o(narrow_count)
  );

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      narrow_expected = '1;
    end else begin
      if (narrow_count != narrow_expected)
        fail($sformatf("narrow time counter %0d, expected %0d", narrow_count, narrow_expected));
      narrow_expected++;
    end
  end

  // RANDOM TEST
  int unsigned check_channel[$];
  int unsigned data_channel [$];
  int unsigned spare_channel[$];

  task automatic random_map();
    int unsigned channels [$];
    int unsigned checks_n;
    int unsigned data_n;
    map = '0;
    for (int unsigned c = 0; c < Channels; c++) channels.push_back(c);
    channels.shuffle();
    checks_n = 1 + $urandom_range(0, 11);
    data_n   = $urandom_range(0, 5);
    check_channel.delete();
    data_channel.delete();
    spare_channel.delete();
    for (int unsigned i = 0; i < checks_n; i++) begin
      set_channel(channels[i], 1, ZqRoleCheck, i);
      check_channel.push_back(channels[i]);
    end
    for (int unsigned i = 0; i < data_n; i++) begin
      set_channel(channels[checks_n+i], 1, ZqRoleData, i);
      data_channel.push_back(channels[checks_n+i]);
    end
    for (int unsigned i = 0; i < 3; i++) spare_channel.push_back(channels[checks_n+data_n+i]);
    check_count = 9'(checks_n);
    data_count  = 9'(data_n);
  endtask

  typedef struct {
    int unsigned channel;
    int unsigned round;
    bit final_round;
  } item_t;

  function automatic void round_items(input int unsigned round_number, ref item_t items[$]);
    bit final_round;
    item_t it;
    final_round = $urandom_range(0, 4) == 0;
    items.delete();
    foreach (check_channel[i]) begin
      if ($urandom_range(0, 19) != 0)
        items.push_back('{check_channel[i], round_number, final_round});
    end
    foreach (data_channel[i]) begin
      if (final_round ? $urandom_range(0, 19) != 0 : $urandom_range(0, 9) == 0)
        items.push_back('{data_channel[i], round_number, final_round});
    end
    if ($urandom_range(0, 9) == 0 && items.size() != 0) begin
      it = items[$urandom_range(0, items.size()-1)];
      items.push_back(it);
    end
    if ($urandom_range(0, 19) == 0) items.push_back('{spare_channel[0], round_number, 0});
    items.shuffle();
  endfunction

  // In the ADC build, one entry in 20 is an OVERRUN entry and one in 40 is far.
  task automatic send_flagged(input int unsigned channel, input int unsigned round_number,
                              input bit final_round = 0);
    send(channel, round_number, final_round, $urandom_range(0, 19) == 0, $urandom_range(0, 39) == 0,
         $urandom_range(0, 3) != 0);
  endtask

  task automatic test_random(input int unsigned rounds_n, input int unsigned timeout_cycles);
    item_t current[$];
    item_t upcoming[$];
    item_t it;
    int unsigned cur;
    int unsigned start;
    int unsigned pick;
    drain();
    random_map();
    start   = $urandom_range(0, 3) == 0 ? 'hFFE0 + $urandom_range(0, 31) : $urandom_range(0, 65535);
    timeout = 24'(timeout_cycles);
    do_restart(start);
    clear_logs();
    cur = start;
    round_items(cur, current);
    round_items(r16(cur + 1), upcoming);
    for (int unsigned n = 0; n < rounds_n; n++) begin
      while (current.size() != 0) begin
        pick = $urandom_range(0, 99);
        if (pick < 3) begin
          idle($urandom_range(1, timeout_cycles > 200 ? 400 : 2 * timeout_cycles));
        end else if (pick < 5) begin
          send_flagged(check_channel[0], r16(cur - $urandom_range(1, 40)));
        end else if (pick < 13 && upcoming.size() != 0) begin
          it = upcoming.pop_front();
          send_flagged(it.channel, it.round, it.final_round);
        end else begin
          it = current.pop_front();
          send_flagged(it.channel, it.round, it.final_round);
        end
      end
      pick = $urandom_range(0, 199);
      if (pick < 4) begin
        // Jump inside the window
        cur = r16(cur + $urandom_range(2, 31));
        current = upcoming;
        round_items(cur, upcoming);
        foreach (upcoming[i]) current.push_back(upcoming[i]);
        round_items(r16(cur + 1), upcoming);
      end else if (pick < 6) begin
        // Link outage
        cur = r16(cur + $urandom_range(33, 20000));
        send(check_channel[0], cur);
        if ($urandom_range(0, 3) == 0) send(spare_channel[0], cur);
        send(check_channel[0], r16(cur + $urandom_range(0, 1)));
        cur = r16(cur + 2);
        round_items(cur, current);
        round_items(r16(cur + 1), upcoming);
      end else if (pick < 8) begin
        // Single out-of-range entry
        send(check_channel[0], r16(cur + $urandom_range(40, 30000)));
        current = upcoming;
        cur = r16(cur + 1);
        round_items(r16(cur + 1), upcoming);
      end else begin
        current = upcoming;
        cur = r16(cur + 1);
        round_items(r16(cur + 1), upcoming);
      end
    end
    drain();
    $display(
        "random: C %0d D %0d timeout %0d: %0d records, %0d handovers, dup %0d late %0d range %0d unmapped %0d extra %0d timeouts %0d resyncs %0d skipped %0d",
        check_count, data_count, timeout_cycles, status_log.size(), close_log.size(),
        inc_sum[ZqCntDuplicate], inc_sum[ZqCntLate], inc_sum[ZqCntOutOfRange],
        inc_sum[ZqCntUnmapped], inc_sum[ZqCntExtra], inc_sum[ZqCntTimeout], inc_sum[ZqCntResync],
        inc_sum[ZqCntSkippedRounds]);
    if (Adc) $display("random: overrun %0d, generation %0d", inc_sum[ZqCntOverrun], m_generation);
    $display("random: %0d entries found a round closed by its timer inside the allowed interval",
             timer_seen);
  endtask

  // MAIN
  initial begin
    string only;
    int unsigned random_rounds;
    errors = 0;
    checks = 0;
    swaps_done = 0;
    if (!$value$plusargs("rounds=%d", random_rounds)) random_rounds = 400;
    if (!$value$plusargs("test=%s", only)) only = "all";
    if (!(only inside {"all", "rounds", "order", "timer", "resync", "swap", "adc", "adc_resync",
                       "adc_out_of_step", "adc_swap", "restart", "reset", "random"}))
      $fatal(1, "tb_zq_shot_tagger: no test named %s", only);
    // The swap cases expect the bank chosen at the decide stage, which the ADC build takes from
    // the trigger path instead, and the ADC cases need the ADC build.
    if ((Adc && only == "swap") ||
        (!Adc && only inside {"adc", "adc_resync", "adc_out_of_step", "adc_swap"}))
      $fatal(1, "tb_zq_shot_tagger: test %s does not apply to this build", only);
    base_map();
    #1 rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    idle(2);

    if (only == "all" || only == "rounds") test_rounds();
    if (only == "all" || only == "order") begin
      drain();
      base_map();
      test_order();
    end
    if (only == "all" || only == "timer") begin
      drain();
      base_map();
      test_timer();
    end
    if (only == "all" || only == "resync") begin
      drain();
      base_map();
      test_resync();
    end
    if (!Adc && (only == "all" || only == "swap")) begin
      drain();
      base_map();
      test_swap();
    end
    if (Adc && (only == "all" || only == "adc")) begin
      drain();
      base_map();
      test_adc();
    end
    if (Adc && (only == "all" || only == "adc_resync")) begin
      drain();
      test_adc_resync();
    end
    if (Adc && (only == "all" || only == "adc_out_of_step")) begin
      drain();
      test_adc_out_of_step();
    end
    if (Adc && (only == "all" || only == "adc_swap")) begin
      drain();
      base_map();
      test_adc_swap();
    end
    if (only == "all" || only == "restart") begin
      drain();
      base_map();
      test_restart();
    end
    if (only == "all" || only == "reset") begin
      drain();
      base_map();
      test_reset();
    end
    if (only == "all" || only == "random") begin
      for (int i = 0; i < 4; i++) test_random(random_rounds, 30 + $urandom_range(0, 150));
      test_random(random_rounds, 5000);
    end

    drain();
    if (errors != 0) begin
      $fatal(1, "tb_zq_shot_tagger: FAILED, %0d errors", errors);
    end
    $display("tb_zq_shot_tagger: PASSED, %0d cycles checked", checks);
    $finish;
  end

endmodule
