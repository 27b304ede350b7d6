// Round slots of the detector assembler: entry RAM and arrival masks, addressed by slot.
module zq_round_buffer #(
    parameter zq_pkg::zq_cfg_t Cfg = zq_pkg::ZqCfgIq,
    localparam int unsigned SlotW = $clog2(Cfg.round_slots),
    localparam int unsigned WordW = zq_pkg::ZqPosW - 2,
    localparam int unsigned MaskW = 2 ** zq_pkg::ZqPosW,
    localparam int unsigned DataW = 4 * $bits(zq_pkg::zq_entry_t)
) (
    input logic clk_i,
    input logic rst_ni,

    // records from the lane
    // Only the round, slot, position, status and classification of a result are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               res_valid_i,
    input  zq_pkg::zq_result_t res_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  zq_pkg::zq_round_t  next_emit_i,
    output logic               discard_o,
    output zq_pkg::zq_inc_t    abandoned_o,  // records of abandoned rounds, at their skip
    output logic               busy_o,

    // arrival masks from the tagger, placed by the slot of a round token
    input logic                          close_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input zq_pkg::zq_close_t             close_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [MaskW-1:0] close_mask_i,

    // emitter reads, data one cycle after the request
    input  logic                   word_read_i,
    input  logic [SlotW+WordW-1:0] word_addr_i,
    output logic [      DataW-1:0] word_o,
    input  logic                   mask_read_i,
    input  logic [      SlotW-1:0] mask_slot_i,
    output logic [      MaskW-1:0] mask_o,

    // round the emitter reads, and whether slices of it remain, for the slot checks
    input zq_pkg::zq_round_t read_round_i,
    input logic              read_busy_i,

    // start of a frame, for the count check
    input logic                                     start_valid_i,
    input zq_pkg::zq_round_t                        start_round_i,
    input logic              [           SlotW-1:0] start_slot_i,
    input logic              [zq_pkg::ZqCountW-1:0] start_arrived_i,

    // rounds leaving the queue, taken or dropped
    input logic             leave_valid_i,
    input logic [SlotW-1:0] leave_slot_i,

    // slot of the head token, and whether every record counted for its round is in
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [SlotW-1:0] head_slot_i,  // ADC build only
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             head_done_o,

    input logic restart_i
);

  import zq_pkg::*;

  // The slot and position fields and the ports keep their package widths. Only the low bits
  // that the configuration sizes are used, and the others must be zero.
  localparam int unsigned Slots = Cfg.round_slots;
  localparam int unsigned Positions = Cfg.frame_positions;
  localparam int unsigned PosW = $clog2(Positions);
  localparam int unsigned EntryW = $bits(zq_entry_t);
  localparam int unsigned LanesPerWord = 4;
  localparam int unsigned LaneW = $clog2(LanesPerWord);
  localparam int unsigned GroupW = PosW - LaneW;
  localparam int unsigned WordsPerSlot = Positions / LanesPerWord;

  if ((Slots < 2) || (Slots != (1 << SlotW)) || (SlotW > ZqSlotW)) begin : g_bad_slots
    $error("zq_round_buffer: round slots must be a power of two from 2 to %0d", 2 ** ZqSlotW);
  end

  if ((Positions < 2 * LanesPerWord) || (Positions != (1 << PosW)) || (Positions > MaskW))
  begin : g_bad_positions
    $error("zq_round_buffer: frame positions must be a power of two from 8 to %0d", MaskW);
  end

  // RECORD STAGE
  logic record_valid_q;
  zq_round_t record_round_q;
  logic [SlotW-1:0] record_slot_q;
  logic [PosW-1:0] record_position_q;
  zq_entry_t record_entry_q;

  logic in_frame;
  logic erased;
  zq_entry_t entry;

  // In the ADC build an OVERRUN record fills its position only where the rules give NORMAL, and
  // the tagger marks those.
  if (Cfg.build == ZqBuildAdc) begin : g_fill_adc
    assign in_frame = res_valid_i && res_i.rec.in_frame;
  end else begin : g_fill_iq
    assign in_frame = res_valid_i && (res_i.rec.status inside {ZqStNormal, ZqStOverrun});
  end
  assign erased = res_i.erasure | res_i.leak;

  always_comb begin
    entry = '0;
    entry.leak = res_i.leak;
    entry.erasure = erased;
    entry.value = erased ? '0 : res_i.llr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
    end else begin
      record_valid_q <= in_frame;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_frame) begin
      record_round_q <= res_i.rec.round;
      record_slot_q <= res_i.rec.slot[SlotW-1:0];
      record_position_q <= res_i.rec.position[PosW-1:0];
      record_entry_q <= entry;
    end
  end

  // HANDOVERS
  // The arrival mask, slot and round of a round token, one cycle after the handover
  logic mask_write;
  logic [SlotW-1:0] mask_slot_q;
  /* verilator lint_off UNUSEDSIGNAL */
  zq_round_t mask_round_q;  // IQ build only
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Positions-1:0] mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_write <= 1'b0;
    end else begin
      mask_write <= close_valid_i && (close_i.kind == ZqCloseRound);
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_valid_i) begin
      mask_slot_q <= close_i.slot[SlotW-1:0];
      mask_round_q <= close_i.round;
      mask_q <= close_mask_i[Positions-1:0];
    end
  end

  // DISCARD AND WRITE
  // Rounds from next_emit_i to the end of the newest handover are pending, in queue order, and
  // the held rounds of the tagger follow them. A record is stale when its round lies outside
  // that reach. The distances are unsigned, so the reach follows the queue across a
  // resynchronisation that jumps more than half the round range. Once 2^16 or more rounds are
  // in flight, which long resynchronisations behind a stalled decoder can bring about, the
  // distances wrap and the reach no longer holds every pending round. A record of the round
  // that owns its slot, from the handover until the round leaves the queue, is therefore kept
  // whatever the reach says. The rounds the tagger holds follow the newest handover and stay
  // within the reach at any span.
  localparam int unsigned FutureReach = 2 * Cfg.held_rounds;

  logic handed_valid_q;
  zq_round_t handed_end_q;
  zq_round_t handed_end;
  logic [ZqRoundW:0] reach;
  logic stale;
  logic write;
  logic [SlotW-1:0] write_slot;
  logic [PosW-1:0] write_position;
  zq_entry_t write_entry;
  logic [LaneW-1:0] write_lane;
  logic [DataW-1:0] write_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_valid_q <= 1'b0;
      handed_end_q   <= '0;
    end else if (restart_i) begin
      handed_valid_q <= 1'b0;
    end else if (close_valid_i) begin
      handed_valid_q <= 1'b1;
      handed_end_q <= ((close_i.kind == ZqCloseSkip) ? close_i.last : close_i.round) +
          zq_round_t'(1);
    end
  end

  assign handed_end = handed_valid_q ? handed_end_q : next_emit_i;
  assign reach = {1'b0, zq_round_t'(handed_end - next_emit_i)} + (ZqRoundW + 1)'(FutureReach);
  assign stale = {1'b0, zq_round_t'(record_round_q - next_emit_i)} >= reach;

  if (Cfg.build == ZqBuildAdc) begin : g_adc
    // Records reach the slots in any order, before and long after their round is handed over.
    // A slot has an owner from the handover of its round until the round leaves the queue, and
    // counts the records written into it. The round is complete when the count equals the
    // records that the tagger counted for it. Every state change below lags its cause by one
    // cycle: tokens are registered, and the record check is registered before the write.
    localparam int unsigned HeldW = $bits(zq_inc_t);

    // TOKENS
    logic token_valid_q;
    /* verilator lint_off UNUSEDSIGNAL */
    zq_close_t token_q;  // its last and final_round fields are not used
    /* verilator lint_on UNUSEDSIGNAL */
    logic claim;
    logic skip;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        token_valid_q <= 1'b0;
      end else begin
        token_valid_q <= close_valid_i && !restart_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (close_valid_i) begin
        token_q <= close_i;
      end
    end

    logic [SlotW-1:0] token_slot;

    assign claim = token_valid_q && token_q.kind == ZqCloseRound;
    assign skip = token_valid_q && token_q.kind == ZqCloseSkip;
    assign token_slot = token_q.slot[SlotW-1:0];

    // CURRENT GENERATION
    zq_gen_t generation_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        generation_q <= '0;
      end else if (restart_i) begin
        generation_q <= generation_q + zq_gen_t'(1);
      end else if (token_valid_q) begin
        generation_q <= token_q.generation;
      end
    end

    // SLOT STATE
    logic [Slots-1:0] owned_q;
    zq_round_t owner_round_q[Slots];
    zq_gen_t owner_gen_q[Slots];
    logic [ZqCountW-1:0] expected_q[Slots];
    logic [ZqCountW-1:0] count_q[Slots];
    logic [Slots-1:0] done_q;

    // RECORD CHECK
    // The owner of the record's slot is read as the record arrives, so that the check starts
    // from registers. A handover or a leave of that slot in the same cycle is forwarded.
    zq_gen_t record_gen_q;
    logic look_claim;
    logic look_leave;
    logic seen_owned_q;
    zq_round_t seen_round_q;
    zq_gen_t seen_gen_q;
    logic owned;
    logic owner_match;
    logic keep;
    logic leaving;
    logic claimed;
    logic abandoned_late;

    assign look_claim = claim && token_slot == res_i.rec.slot[SlotW-1:0];
    assign look_leave = leave_valid_i && leave_slot_i == res_i.rec.slot[SlotW-1:0];

    always_ff @(posedge clk_i) begin
      if (in_frame) begin
        record_gen_q <= res_i.rec.generation;
        seen_owned_q <= look_claim || (owned_q[res_i.rec.slot] && !look_leave);
        seen_round_q <= look_claim ? token_q.round : owner_round_q[res_i.rec.slot];
        seen_gen_q   <= look_claim ? token_q.generation : owner_gen_q[res_i.rec.slot];
      end
    end

    logic claim_match;

    assign owned = seen_owned_q;
    assign owner_match = seen_round_q == record_round_q && seen_gen_q == record_gen_q;
    assign leaving = leave_valid_i && leave_slot_i == record_slot_q;
    assign claimed = claim && token_slot == record_slot_q;
    assign claim_match = token_q.round == record_round_q && token_q.generation == record_gen_q;
    assign keep = owned ? owner_match :
        (claimed && claim_match) || (!stale && record_gen_q == generation_q);

    // A record for a slot without an owner, checked in the cycle that a skip clears those
    // slots, would be counted after the clear. Its round was abandoned, so it is discarded.
    assign abandoned_late = keep && !owned && skip;

    // WRITE STAGE
    // A record whose round leaves the queue in its check cycle is discarded and counted, as
    // after the leave, because the slot count it would add to has just been cleared. This
    // happens only to a round dropped before it was complete.
    logic put_valid_q;
    logic put_q;
    logic put_discard_q;
    logic put_owned_q;
    logic [SlotW-1:0] put_slot_q;
    logic [PosW-1:0] put_position_q;
    zq_entry_t put_entry_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        put_valid_q <= 1'b0;
        put_q <= 1'b0;
        put_discard_q <= 1'b0;
      end else begin
        put_valid_q <= record_valid_q;
        put_q <= record_valid_q && keep && !abandoned_late && !(owned && leaving);
        put_discard_q <= record_valid_q && (!keep || abandoned_late || (owned && leaving));
      end
    end

    always_ff @(posedge clk_i) begin
      if (record_valid_q) begin
        put_owned_q <= owned || claimed;
        put_slot_q <= record_slot_q;
        put_position_q <= record_position_q;
        put_entry_q <= record_entry_q;
      end
    end

    assign write = put_q;
    assign write_slot = put_slot_q;
    assign write_position = put_position_q;
    assign write_entry = put_entry_q;
    assign discard_o = put_discard_q;

    // COUNTS
    // Records written into slots without an owner are held in a running total. A handover
    // takes its slot's count out of it, and a skip adds what is left to the discarded records:
    // those records belong to rounds that the resynchronisation abandoned. The count taken by
    // a handover is registered and subtracted one cycle later, a skip included, which keeps
    // the slot read out of the adder. A record written into the slot in the handover cycle is
    // not held at all. The discarded records of a skip are counted one cycle after it.
    logic held_add;
    logic held_inc;
    logic [ZqCountW-1:0] claim_count_q;
    logic [HeldW-1:0] held_q;
    logic [HeldW-1:0] abandoned_q;

    assign held_add = put_q && !put_owned_q;
    assign held_inc = held_add && !(claim && put_slot_q == token_slot);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= '0;
        claim_count_q <= '0;
        abandoned_q <= '0;
      end else if (restart_i) begin
        held_q <= '0;
        claim_count_q <= '0;
        abandoned_q <= '0;
      end else begin
        // A skip never shares its cycle with a handover.
        held_q <= skip ? '0 : held_q + HeldW'(held_inc) - HeldW'(claim_count_q);
        claim_count_q <= claim ? count_q[token_slot] : '0;
        abandoned_q <= skip ? held_q + HeldW'(held_add) - HeldW'(claim_count_q) : '0;
      end
    end

    assign abandoned_o = abandoned_q;

    // Every slot increments its own count. One shared incrementer behind the slot read, fanning
    // out to all 128 counts, did not meet the clock.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owned_q <= '0;
        done_q  <= '0;
        for (int unsigned s = 0; s < Slots; s++) begin
          count_q[s] <= '0;
        end
      end else if (restart_i) begin
        owned_q <= '0;
        done_q  <= '0;
        for (int unsigned s = 0; s < Slots; s++) begin
          count_q[s] <= '0;
        end
      end else begin
        for (int unsigned s = 0; s < Slots; s++) begin
          if (claim && token_slot == SlotW'(s)) begin
            owned_q[s] <= 1'b1;
          end else if (leave_valid_i && leave_slot_i == SlotW'(s)) begin
            owned_q[s] <= 1'b0;
          end
          if ((leave_valid_i && leave_slot_i == SlotW'(s)) || (skip && !owned_q[s])) begin
            count_q[s] <= '0;
          end else if (put_q && put_slot_q == SlotW'(s)) begin
            count_q[s] <= count_q[s] + ZqCountW'(1);
          end
          done_q[s] <= owned_q[s] && count_q[s] == expected_q[s];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (claim) begin
        owner_round_q[token_slot] <= token_q.round;
        owner_gen_q[token_slot] <= token_q.generation;
        expected_q[token_slot] <= token_q.arrived;
      end
    end

    // The head token changes rarely, and the flag is one register behind the counts.
    assign head_done_o = done_q[head_slot_i];
    assign busy_o = record_valid_q || put_valid_q;
  end else begin : g_iq
    // Records of a round arrive before its handover, and after it only while the queue's delay
    // line holds the round. The owner of the record's slot is read as the record arrives. A
    // handover of that slot in the same cycle, or in the cycle the record is checked, is
    // forwarded.
    logic [Slots-1:0] owned_q;
    zq_round_t owner_round_q[Slots];
    logic look_claim;
    logic look_leave;
    logic seen_owned_q;
    zq_round_t seen_round_q;
    logic claim_match;
    logic owner_match;
    logic keep;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owned_q <= '0;
      end else if (restart_i) begin
        owned_q <= '0;
      end else begin
        for (int unsigned s = 0; s < Slots; s++) begin
          if (mask_write && mask_slot_q == SlotW'(s)) begin
            owned_q[s] <= 1'b1;
          end else if (leave_valid_i && leave_slot_i == SlotW'(s)) begin
            owned_q[s] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (mask_write) begin
        owner_round_q[mask_slot_q] <= mask_round_q;
      end
    end

    assign look_claim = mask_write && mask_slot_q == res_i.rec.slot[SlotW-1:0];
    assign look_leave = leave_valid_i && leave_slot_i == res_i.rec.slot[SlotW-1:0];

    always_ff @(posedge clk_i) begin
      if (in_frame) begin
        seen_owned_q <= look_claim || (owned_q[res_i.rec.slot[SlotW-1:0]] && !look_leave);
        seen_round_q <= look_claim ? mask_round_q : owner_round_q[res_i.rec.slot[SlotW-1:0]];
      end
    end

    assign claim_match = mask_write && mask_slot_q == record_slot_q &&
        mask_round_q == record_round_q;
    assign owner_match = (seen_owned_q && seen_round_q == record_round_q) || claim_match;
    assign keep = owner_match || !stale;

    assign write = record_valid_q && keep;
    assign write_slot = record_slot_q;
    assign write_position = record_position_q;
    assign write_entry = record_entry_q;
    assign discard_o = record_valid_q && !keep;
    assign abandoned_o = '0;
    assign head_done_o = 1'b1;
    assign busy_o = record_valid_q;
  end

  assign write_lane = write_position[LaneW-1:0];

  always_comb begin
    write_mask = '0;
    write_mask[write_lane*EntryW+:EntryW] = '1;
  end

  logic [SlotW+GroupW-1:0] word_addr;

  assign word_addr = {word_addr_i[SlotW+WordW-1:WordW], word_addr_i[GroupW-1:0]};

  zq_ram_1r1w #(
      .Depth(Slots * WordsPerSlot),
      .Width(DataW)
  ) u_entries (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i({write_slot, write_position[PosW-1:LaneW]}),
      .wdata_i({LanesPerWord{write_entry}}),
      .wmask_i(write_mask),
      .re_i   (word_read_i),
      .raddr_i(word_addr),
      .rdata_o(word_o)
  );

  // ARRIVAL MASKS
  logic [Positions-1:0] mask_rdata;

  zq_ram_1r1w #(
      .Depth(Slots),
      .Width(Positions)
  ) u_masks (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (mask_write),
      .waddr_i(mask_slot_q),
      .wdata_i(mask_q),
      .wmask_i('1),
      .re_i   (mask_read_i),
      .raddr_i(mask_slot_i),
      .rdata_o(mask_rdata)
  );

  assign mask_o = MaskW'(mask_rdata);

`ifndef SYNTHESIS
  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */
  // FIELDS ABOVE THE CONFIGURED SIZE
  logic record_outside;
  logic close_outside;
  logic word_outside;

  assign record_outside = in_frame && (res_i.rec.slot != ZqSlotW'(res_i.rec.slot[SlotW-1:0]) ||
      res_i.rec.position != ZqPosW'(res_i.rec.position[PosW-1:0]));
  assign close_outside = close_valid_i && (close_i.slot != ZqSlotW'(close_i.slot[SlotW-1:0]) ||
      close_mask_i != MaskW'(close_mask_i[Positions-1:0]));
  assign word_outside = word_read_i && word_addr_i[WordW-1:0] != WordW'(word_addr_i[GroupW-1:0]);

  a_record_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !record_outside)
  else
    $error(
        "zq_round_buffer: record of slot %0d at position %0d lies outside the buffer",
        $sampled(
            res_i.rec.slot
        ),
        $sampled(
            res_i.rec.position
        )
    );

  a_close_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !close_outside)
  else
    $error(
        "zq_round_buffer: handover of slot %0d, or its mask, lies outside the buffer",
        $sampled(
            close_i.slot
        )
    );

  a_word_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !word_outside)
  else
    $error(
        "zq_round_buffer: word %0d read past the %0d words of a slot",
        $sampled(
            word_addr_i[WordW-1:0]
        ),
        WordsPerSlot
    );

  // SLOT OWNERS FROM THE PORTS
  // The owner checks keep their own record of each slot's round, built from the handovers,
  // leaves and restarts at the ports, so that a fault in the owner registers above cannot hide
  // from them. A handover wins over the leave of the slot's previous round in the same cycle.
  logic [Slots-1:0] rule_owned;
  zq_round_t rule_round[Slots];
  zq_gen_t rule_gen[Slots];
  logic [Slots-1:0] rule_owned_q;
  zq_round_t rule_round_q[Slots];
  zq_gen_t rule_gen_q[Slots];

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      rule_owned[s] = rule_owned_q[s];
      rule_round[s] = rule_round_q[s];
      rule_gen[s]   = rule_gen_q[s];
      if (restart_i) begin
        rule_owned[s] = 1'b0;
      end else if (close_valid_i && close_i.kind == ZqCloseRound &&
                   close_i.slot == ZqSlotW'(s)) begin
        rule_owned[s] = 1'b1;
        rule_round[s] = close_i.round;
        rule_gen[s]   = close_i.generation;
      end else if (leave_valid_i && leave_slot_i == SlotW'(s)) begin
        rule_owned[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rule_owned_q <= '0;
    end else begin
      rule_owned_q <= rule_owned;
    end
  end

  always_ff @(posedge clk_i) begin
    rule_round_q <= rule_round;
    rule_gen_q   <= rule_gen;
  end

  // RECORDS AGAINST THE OWNERS
  // A record is checked in the cycle after it arrives, from the record stage, which holds the
  // port's fields as they came, against the owners after its arrival cycle. The generation is
  // compared in the ADC build only.
  logic arrival_owned;
  logic arrival_own;

  assign arrival_owned = record_valid_q && rule_owned_q[record_slot_q];

  if (Cfg.build == ZqBuildAdc) begin : g_arrival_adc
    assign arrival_own = arrival_owned &&
        rule_round_q[record_slot_q] == record_round_q &&
        rule_gen_q[record_slot_q] == g_adc.record_gen_q;
  end else begin : g_arrival_iq
    assign arrival_own = arrival_owned && rule_round_q[record_slot_q] == record_round_q;
  end

  if (Cfg.build != ZqBuildAdc) begin : g_iq_checks
    // SLOT TAGS
    // A round holds its slot from its first record or its mask until it is read out, dropped or
    // reported as skipped. A record of a skipped round may still land on the slot of a later
    // round, which is harmless while that round has no entry yet.
    zq_round_t tag_q[Slots];
    logic [Slots-1:0] live_q;
    logic [Slots-1:0] masked_q;
    logic [Slots-1:0] queued_q;
    logic [ZqCountW-1:0] count_q[Slots];

    logic token_valid_q;
    zq_close_kind_e token_kind_q;
    zq_round_t token_round_q;
    zq_round_t token_last_q;
    logic [SlotW-1:0] token_slot_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        token_valid_q <= 1'b0;
      end else begin
        token_valid_q <= close_valid_i;
      end
    end

    always_ff @(posedge clk_i) begin
      token_kind_q  <= close_i.kind;
      token_round_q <= close_i.round;
      token_last_q  <= close_i.last;
      token_slot_q  <= close_i.slot[SlotW-1:0];
    end

    logic token_skip;
    logic [Slots-1:0] finished;
    logic [Slots-1:0] released;

    assign token_skip = token_valid_q && token_kind_q == ZqCloseSkip;

    // SKIPPED RANGES
    // A skip abandons the rounds the tagger held, at most Held from the first of its range, at
    // consecutive slots from its own. The tagger reports a skip once every record of those
    // rounds has entered the lane, so the last of them reach the buffer within one lane latency
    // after the report. Records that come before the report take their slot by the tag, and the
    // skip releases it. A record that reaches its round's slot inside the window of the skip
    // that abandoned the round belongs to that round, whatever round now holds the slot,
    // because skips that add up to a multiple of 2^16 bring the number back at the same slot a
    // few cycles later. A new round never lies in the range of the skip that started it, and a
    // further resynchronisation takes two more entries, so a record of a new round arrives
    // after the window of every earlier skip.
    localparam int unsigned Held = Cfg.held_rounds;
    localparam int unsigned SkipWindow = ZqLaneLatency;

    logic [SkipWindow-1:0] skip_valid_q;
    zq_round_t skip_first_q[SkipWindow];
    zq_round_t skip_count_q[SkipWindow];  // rounds it can have abandoned
    logic [SlotW-1:0] skip_slot_q[SkipWindow];
    zq_round_t token_span;
    zq_round_t token_count;

    function automatic logic abandoned_by(zq_round_t first, zq_round_t count,
                                          logic [SlotW-1:0] slot, zq_round_t round_number,
                                          logic [SlotW-1:0] round_slot);
      zq_round_t offset;
      offset = round_number - first;
      return offset < count && round_slot == slot + SlotW'(offset);
    endfunction

    assign token_span = token_last_q - token_round_q;
    assign token_count = (token_span < zq_round_t'(Held)) ? token_span + zq_round_t'(1) :
        zq_round_t'(Held);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        skip_valid_q <= '0;
      end else if (restart_i) begin
        skip_valid_q <= '0;
      end else begin
        skip_valid_q <= {skip_valid_q[SkipWindow-2:0], token_skip};
      end
    end

    always_ff @(posedge clk_i) begin
      skip_first_q[0] <= token_round_q;
      skip_count_q[0] <= token_count;
      skip_slot_q[0]  <= token_slot_q;
      for (int unsigned k = 1; k < SkipWindow; k++) begin
        skip_first_q[k] <= skip_first_q[k-1];
        skip_count_q[k] <= skip_count_q[k-1];
        skip_slot_q[k]  <= skip_slot_q[k-1];
      end
    end

    // Read out or dropped, or abandoned by a resync before the round was handed over. A handed
    // over round stays queued until the queue takes or drops it by its slot. Round numbers would
    // not do, because merged skips behind a stalled decoder can bring a waiting round's number
    // back before that round leaves.
    always_comb begin
      for (int unsigned s = 0; s < Slots; s++) begin
        finished[s] = masked_q[s] && !queued_q[s] && !(read_busy_i && tag_q[s] == read_round_i);
        released[s] = !masked_q[s] && token_skip && round_diff(tag_q[s], token_round_q) >= 0 &&
            round_diff(token_last_q, tag_q[s]) >= 0;
      end
    end

    logic [Slots-1:0] holder;
    logic record_match;
    logic record_own;
    logic record_abandoned;
    logic record_takes;
    logic record_clash;
    logic mask_own;
    logic mask_clash;
    logic mask_fresh;

    assign holder = live_q & ~finished & ~released;
    assign mask_own = live_q[mask_slot_q] && tag_q[mask_slot_q] == token_round_q;
    assign mask_clash = mask_write && holder[mask_slot_q] && !mask_own;
    assign mask_fresh = mask_write && mask_slot_q == record_slot_q && !mask_own;
    assign record_match = (mask_write && mask_slot_q == record_slot_q) ? token_round_q ==
      record_round_q : live_q[record_slot_q] && tag_q[record_slot_q] == record_round_q;
    assign record_own = record_match && !record_abandoned;

    // abandoned by this cycle's skip or one inside its window
    always_comb begin
      record_abandoned = token_skip &&
          abandoned_by(token_round_q, token_count, token_slot_q, record_round_q, record_slot_q);
      for (int unsigned k = 0; k < SkipWindow; k++) begin
        if (skip_valid_q[k] && abandoned_by(
                skip_first_q[k], skip_count_q[k], skip_slot_q[k], record_round_q, record_slot_q
            )) begin
          record_abandoned = 1'b1;
        end
      end
    end

    assign record_takes = write && !record_own && !record_abandoned;
    assign record_clash = write && (record_abandoned ?
      holder[record_slot_q] && count_q[record_slot_q] != '0 :
      !record_own && (holder[record_slot_q] || (mask_write && mask_slot_q == record_slot_q)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q   <= '0;
        masked_q <= '0;
        queued_q <= '0;
        for (int unsigned s = 0; s < Slots; s++) begin
          tag_q[s]   <= '0;
          count_q[s] <= '0;
        end
      end else if (restart_i) begin
        live_q   <= '0;
        masked_q <= '0;
        queued_q <= '0;
      end else begin
        live_q <= holder;
        if (leave_valid_i) begin
          queued_q[leave_slot_i] <= 1'b0;
        end
        if (mask_write) begin
          tag_q[mask_slot_q] <= token_round_q;
          live_q[mask_slot_q] <= 1'b1;
          masked_q[mask_slot_q] <= 1'b1;
          queued_q[mask_slot_q] <= 1'b1;
          if (!mask_own) begin
            count_q[mask_slot_q] <= '0;
          end
        end
        if (write && record_own) begin
          count_q[record_slot_q] <= (mask_fresh ? '0 : count_q[record_slot_q]) + ZqCountW'(1);
        end
        if (record_takes) begin
          tag_q[record_slot_q] <= record_round_q;
          live_q[record_slot_q] <= 1'b1;
          masked_q[record_slot_q] <= 1'b0;
          count_q[record_slot_q] <= ZqCountW'(1);
        end
      end
    end

    // CHECKS
    // Messages print sampled values, since the action blocks run after the registers update.
    zq_round_t record_holder;
    logic [SlotW-1:0] word_slot;
    logic [SlotW-1:0] read_slot;
    logic read_wrong;
    logic start_pending;
    logic [ZqCountW-1:0] start_count;
    logic start_wrong;
    logic late_record;

    assign record_holder = (mask_write && mask_slot_q == record_slot_q) ? token_round_q :
      tag_q[record_slot_q];
    assign word_slot = word_addr_i[SlotW+WordW-1:WordW];
    assign read_slot = mask_read_i ? mask_slot_i : word_slot;
    assign read_wrong = (word_read_i || mask_read_i) &&
      !(live_q[read_slot] && masked_q[read_slot] && tag_q[read_slot] == read_round_i);
    assign start_pending = write && record_own && record_round_q == start_round_i;
    assign start_count = count_q[start_slot_i] + ZqCountW'(start_pending);
    assign start_wrong = start_valid_i && (!(live_q[start_slot_i] && tag_q[start_slot_i] ==
      start_round_i) || start_count != start_arrived_i);
    assign late_record = write && word_read_i && record_round_q == read_round_i;

    a_record_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !record_clash)
    else
      $error(
          "zq_round_buffer: record of round %0d writes slot %0d held by round %0d",
          $sampled(
              record_round_q
          ),
          $sampled(
              record_slot_q
          ),
          $sampled(
              record_holder
          )
      );

    a_mask_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !mask_clash)
    else
      $error(
          "zq_round_buffer: mask of round %0d writes slot %0d held by round %0d",
          $sampled(
              token_round_q
          ),
          $sampled(
              mask_slot_q
          ),
          $sampled(
              tag_q[mask_slot_q]
          )
      );

    a_read_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !read_wrong)
    else
      $error(
          "zq_round_buffer: round %0d read from slot %0d of round %0d",
          $sampled(
              read_round_i
          ),
          $sampled(
              read_slot
          ),
          $sampled(
              tag_q[read_slot]
          )
      );

    a_start_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !start_wrong)
    else
      $error(
          "zq_round_buffer: round %0d starts in slot %0d with %0d entries, %0d arrived",
          $sampled(
              start_round_i
          ),
          $sampled(
              start_slot_i
          ),
          $sampled(
              start_count
          ),
          $sampled(
              start_arrived_i
          )
      );

    a_leave_queued :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(leave_valid_i && !queued_q[leave_slot_i]))
    else
      $error("zq_round_buffer: a round leaves slot %0d, which holds none", $sampled(leave_slot_i));

    a_no_late_record :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !late_record)
    else
      $error(
          "zq_round_buffer: record for round %0d arrives while its frame is read", record_round_q
      );

    // RECORDS OF THE OWNER
    // A record of its slot's owner is written in its check cycle, however many rounds are in
    // flight. A record of an abandoned round is written while it lies within the kept rounds.
    // Outside them it is discarded, unless it carries the number of the round that now owns its
    // slot, when it is written. Outside them either outcome passes here.
    logic owner_dropped;

    assign owner_dropped = (record_abandoned ? record_valid_q && !stale : arrival_own) &&
        !(write && write_slot == record_slot_q && write_position == record_position_q);

    a_owner_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !owner_dropped)
    else
      $error(
          "zq_round_buffer: record of round %0d discarded, although it must be written to slot %0d",
          $sampled(
              record_round_q
          ),
          $sampled(
              record_slot_q
          )
      );
  end else begin : g_adc_checks
    // Messages print sampled values, since the action blocks run after the registers update.
    localparam int unsigned HeldCheckW = $bits(zq_inc_t) + 1;
    localparam int unsigned HeldW = $bits(zq_inc_t);

    logic [Slots-1:0] over;
    zq_round_t put_round_q;
    logic late_put;
    logic start_wrong;
    logic claim_taken;
    logic leave_free;
    logic held_short;

    always_comb begin
      for (int unsigned s = 0; s < Slots; s++) begin
        over[s] = g_adc.owned_q[s] && g_adc.count_q[s] > g_adc.expected_q[s];
      end
    end

    always_ff @(posedge clk_i) begin
      if (record_valid_q) begin
        put_round_q <= record_round_q;
      end
    end

    assign late_put = g_adc.put_q && read_busy_i && put_round_q == read_round_i &&
        g_adc.put_owned_q;
    assign start_wrong = start_valid_i && !(g_adc.owned_q[start_slot_i] &&
        g_adc.owner_round_q[start_slot_i] == start_round_i &&
        g_adc.count_q[start_slot_i] == start_arrived_i);
    assign claim_taken = g_adc.claim && g_adc.owned_q[g_adc.token_slot];
    assign leave_free = leave_valid_i && !g_adc.owned_q[leave_slot_i];
    assign held_short = {1'b0, g_adc.held_q} + HeldCheckW'(g_adc.held_inc) <
        HeldCheckW'(g_adc.claim_count_q);

    a_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) over == '0)
    else $error("zq_round_buffer: slots %h hold more records than arrived", $sampled(over));

    a_start_complete :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !start_wrong)
    else
      $error(
          "zq_round_buffer: round %0d starts in slot %0d with %0d records, %0d arrived",
          $sampled(
              start_round_i
          ),
          $sampled(
              start_slot_i
          ),
          $sampled(
              g_adc.count_q[start_slot_i]
          ),
          $sampled(
              start_arrived_i
          )
      );

    a_claim_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !claim_taken)
    else
      $error(
          "zq_round_buffer: round %0d handed over to slot %0d, which has an owner",
          $sampled(
              g_adc.token_q.round
          ),
          $sampled(
              g_adc.token_slot
          )
      );

    a_leave_owned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !leave_free)
    else
      $error(
          "zq_round_buffer: a round leaves slot %0d, which has no owner", $sampled(leave_slot_i)
      );

    a_held_covers :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !held_short)
    else
      $error(
          "zq_round_buffer: a handover takes %0d records, %0d are held",
          $sampled(
              g_adc.claim_count_q
          ),
          $sampled(
              g_adc.held_q
          )
      );

    a_no_late_record :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !late_put)
    else
      $error(
          "zq_round_buffer: record for round %0d arrives while its frame is read",
          $sampled(
              put_round_q
          )
      );

    // HANDOVER AND RECORD RULES
    // The tagger's next slot is followed from the handovers, in step with handed_end_q.
    logic [SlotW-1:0] next_slot_q;
    logic token_wrong;
    logic restart_busy;
    logic [ZqRoundW-1:0] ahead;
    logic ahead_in_reach;
    logic record_current;
    logic record_ahead_wrong;
    logic record_behind;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_slot_q <= '0;
      end else if (restart_i) begin
        next_slot_q <= '0;
      end else if (close_valid_i) begin
        next_slot_q <= close_i.slot[SlotW-1:0] + SlotW'(close_i.kind == ZqCloseRound);
      end
    end

    assign token_wrong = (g_adc.claim && g_adc.token_q.generation != g_adc.generation_q) ||
        (g_adc.skip && g_adc.token_q.generation != g_adc.generation_q + zq_gen_t'(1));
    assign restart_busy = restart_i && (in_frame || record_valid_q || g_adc.put_valid_q ||
        close_valid_i || g_adc.token_valid_q);

    // A kept record of the current generation either has its slot's owner or belongs to a
    // round the tagger still holds, at the slot that round will take, and that slot is free.
    // The core asserts this, because the tagger guarantees it and a testbench of the assembler
    // alone need not.
    assign ahead = record_round_q - handed_end;
    assign ahead_in_reach = ahead < ZqRoundW'(FutureReach);
    assign record_current = record_valid_q && !stale && !g_adc.skip &&
        g_adc.record_gen_q == g_adc.generation_q;
    assign record_ahead_wrong = record_current && ahead_in_reach &&
        (g_adc.owned || record_slot_q != next_slot_q + SlotW'(ahead));
    assign record_behind = record_current && !ahead_in_reach && !g_adc.owned && !g_adc.claimed;

    a_token_generation :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !token_wrong)
    else
      $error(
          "zq_round_buffer: token of generation %0d after generation %0d",
          $sampled(
              g_adc.token_q.generation
          ),
          $sampled(
              g_adc.generation_q
          )
      );

    a_restart_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !restart_busy)
    else $error("zq_round_buffer: restart with a record or a handover on its way");

    // SLOT OWNERS
    for (genvar s = 0; s < Slots; s++) begin : g_owner_checks
      logic staying;
      logic staying_q;
      logic owned;
      logic [$bits(zq_round_t)+$bits(zq_gen_t)+ZqCountW-1:0] owner;
      logic [$bits(zq_round_t)+$bits(zq_gen_t)+ZqCountW-1:0] owner_q;

      assign staying = g_adc.owned_q[s] && !restart_i &&
          !(leave_valid_i && leave_slot_i == SlotW'(s));
      assign owned = g_adc.owned_q[s];
      assign owner = {g_adc.owner_round_q[s], g_adc.owner_gen_q[s], g_adc.expected_q[s]};

      // The previous cycle's values are held in flops of this loop's own and the check is
      // made within one cycle: an implication across cycles inside a generate loop was
      // evaluated by Verilator with the antecedent of another instance.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) staying_q <= 1'b0;
        else staying_q <= staying;
      end

      always_ff @(posedge clk_i) owner_q <= owner;

      a_owner_kept :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !staying_q || (owned && owner == owner_q))
      else $error("zq_round_buffer: slot %0d changed its owner before its round left", s);
    end

    // WRITES
    // A record is written one cycle after its check. A record of its slot's owner is written
    // there unless the owner leaves in the check cycle, and a record for a slot that another
    // round owns is never written.
    logic outcome_wrong;
    logic owner_leaving;
    logic owner_record_q;
    logic foreign_record_q;
    logic [SlotW-1:0] checked_slot_q;
    logic [PosW-1:0] checked_position_q;
    zq_round_t checked_round_q;
    zq_round_t checked_owner_q;
    logic put_foreign;
    logic owner_dropped;

    assign outcome_wrong = (g_adc.put_q || g_adc.put_discard_q) != g_adc.put_valid_q ||
        (g_adc.put_q && g_adc.put_discard_q);
    assign owner_leaving = leave_valid_i && leave_slot_i == record_slot_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owner_record_q   <= 1'b0;
        foreign_record_q <= 1'b0;
      end else begin
        owner_record_q   <= arrival_own && !owner_leaving && !restart_i;
        foreign_record_q <= arrival_owned && !arrival_own && !restart_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (record_valid_q) begin
        checked_slot_q <= record_slot_q;
        checked_position_q <= record_position_q;
        checked_round_q <= record_round_q;
        checked_owner_q <= rule_round_q[record_slot_q];
      end
    end

    assign put_foreign = foreign_record_q && write;
    assign owner_dropped = owner_record_q && !(write && write_slot == checked_slot_q &&
        write_position == checked_position_q);

    a_record_outcome :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !outcome_wrong)
    else $error("zq_round_buffer: a record is both or neither written and discarded");

    a_put_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !put_foreign)
    else
      $error(
          "zq_round_buffer: record of round %0d written into slot %0d of round %0d",
          $sampled(
              checked_round_q
          ),
          $sampled(
              checked_slot_q
          ),
          $sampled(
              checked_owner_q
          )
      );

    a_owner_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !owner_dropped)
    else
      $error(
          "zq_round_buffer: record of round %0d discarded, although its round owns slot %0d",
          $sampled(
              checked_round_q
          ),
          $sampled(
              checked_slot_q
          )
      );

    // ARRIVALS
    // One bit per slot and position, set by a write and cleared when the round leaves, or at a
    // skip while the slot has no owner. A clear wins over a write in the same cycle.
    logic [Positions-1:0] arrived_q[Slots];
    logic put_twice;
    logic count_wrong;
    logic [ZqCountW-1:0] head_arrivals;
    logic [ZqCountW-1:0] put_arrivals;
    logic head_known;
    logic head_known_q;
    logic [SlotW-1:0] head_slot_q;
    logic head_done_q;
    logic head_wrong;
    logic skip_q;
    logic [HeldW-1:0] abandoned_expected_q;
    logic abandoned_wrong;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned s = 0; s < Slots; s++) begin
          arrived_q[s] <= '0;
        end
      end else if (restart_i) begin
        for (int unsigned s = 0; s < Slots; s++) begin
          arrived_q[s] <= '0;
        end
      end else begin
        for (int unsigned s = 0; s < Slots; s++) begin
          if ((leave_valid_i && leave_slot_i == SlotW'(s)) || (g_adc.skip && !g_adc.owned_q[s]))
          begin
            arrived_q[s] <= '0;
          end else if (g_adc.put_q && g_adc.put_slot_q == SlotW'(s)) begin
            arrived_q[s][g_adc.put_position_q] <= 1'b1;
          end
        end
      end
    end

    // Records written into each slot since it was cleared, for the abandoned count
    logic [ZqCountW-1:0] writes_q[Slots];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned s = 0; s < Slots; s++) begin
          writes_q[s] <= '0;
        end
      end else if (restart_i) begin
        for (int unsigned s = 0; s < Slots; s++) begin
          writes_q[s] <= '0;
        end
      end else begin
        for (int unsigned s = 0; s < Slots; s++) begin
          if ((leave_valid_i && leave_slot_i == SlotW'(s)) || (g_adc.skip && !g_adc.owned_q[s]))
          begin
            writes_q[s] <= '0;
          end else if (g_adc.put_q && g_adc.put_slot_q == SlotW'(s)) begin
            writes_q[s] <= writes_q[s] + ZqCountW'(1);
          end
        end
      end
    end

    function automatic logic [HeldW-1:0] unowned_writes();
      logic [HeldW-1:0] total;
      total = '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        if (!g_adc.owned_q[s]) begin
          total = total + HeldW'(writes_q[s]);
        end
      end
      return total;
    endfunction

    // The head flag is compared only while the head slot stays, and the abandoned records are
    // summed only at a skip, to keep the checks light in simulation.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_known_q <= 1'b0;
        skip_q <= 1'b0;
      end else begin
        head_known_q <= !restart_i && head_known;
        skip_q <= g_adc.skip && !restart_i;
      end
    end

    always_ff @(posedge clk_i) begin
      head_slot_q <= head_slot_i;
      head_done_q <= g_adc.owned_q[head_slot_i] && ZqCountW'($countones(
          arrived_q[head_slot_i]
      )) == g_adc.expected_q[head_slot_i];
      if (g_adc.skip) begin
        abandoned_expected_q <= unowned_writes() + HeldW'(g_adc.put_q && !g_adc.put_owned_q);
      end
    end

    // Arrivals are compared in owned slots, where only records of the owner's round land. A
    // record outside the tagger's rules may still fill a slot without an owner twice.
    assign put_twice = g_adc.put_q && g_adc.put_owned_q &&
        arrived_q[g_adc.put_slot_q][g_adc.put_position_q];
    assign head_known = !$isunknown(head_slot_i);
    assign head_arrivals = ZqCountW'($countones(arrived_q[head_slot_i]));
    assign put_arrivals = ZqCountW'($countones(arrived_q[g_adc.put_slot_q]));
    assign count_wrong = (head_known && g_adc.owned_q[head_slot_i] &&
        g_adc.count_q[head_slot_i] != head_arrivals) ||
        (g_adc.put_q && g_adc.put_owned_q && g_adc.count_q[g_adc.put_slot_q] != put_arrivals);
    assign head_wrong = head_known && head_known_q && head_slot_i == head_slot_q &&
        head_done_o != head_done_q;
    assign abandoned_wrong = skip_q ? abandoned_o != abandoned_expected_q : abandoned_o != '0;

    a_arrival_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !put_twice)
    else
      $error(
          "zq_round_buffer: position %0d of slot %0d written twice for one round",
          $sampled(
              g_adc.put_position_q
          ),
          $sampled(
              g_adc.put_slot_q
          )
      );

    a_arrival_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !count_wrong)
    else $error("zq_round_buffer: a slot count differs from the positions written");

    a_head_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !head_wrong)
    else
      $error(
          "zq_round_buffer: head flag %0d for slot %0d disagrees with its arrivals",
          $sampled(
              head_done_o
          ),
          $sampled(
              head_slot_i
          )
      );

    a_abandoned_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !abandoned_wrong)
    else
      $error(
          "zq_round_buffer: %0d abandoned records counted, %0d expected",
          $sampled(
              abandoned_o
          ),
          $sampled(
              abandoned_expected_q
          )
      );
  end

  // ARRIVAL MASK OF A SLOT
  // Each slot keeps a copy of the mask written by its round token, from that write until the
  // round leaves. A read of the slot in that time must return the copy. A read of the slot
  // being written in the same cycle returns the old data and is not compared.
  logic [Positions-1:0] mask_copy_q[Slots];
  logic [Slots-1:0] mask_kept_q;
  logic mask_check_q;
  logic [Positions-1:0] mask_expected_q;
  logic mask_wrong;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_kept_q  <= '0;
      mask_check_q <= 1'b0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (mask_write && mask_slot_q == SlotW'(s)) begin
          mask_kept_q[s] <= 1'b1;
        end else if (restart_i || (leave_valid_i && leave_slot_i == SlotW'(s))) begin
          mask_kept_q[s] <= 1'b0;
        end
      end
      mask_check_q <= mask_read_i && mask_kept_q[mask_slot_i] &&
          !(mask_write && mask_slot_q == mask_slot_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (mask_write) begin
      mask_copy_q[mask_slot_q] <= mask_q;
    end
    if (mask_read_i) begin
      mask_expected_q <= mask_copy_q[mask_slot_i];
    end
  end

  assign mask_wrong = mask_check_q && mask_o != MaskW'(mask_expected_q);

  a_mask_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mask_wrong)
  else
    $error(
        "zq_round_buffer: mask read %h differs from the mask %h handed over with the round",
        $sampled(
            mask_o
        ),
        $sampled(
            mask_expected_q
        )
    );
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
