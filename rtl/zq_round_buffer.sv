// Round slots of the detector assembler: entry RAM, arrival masks and slot tags.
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
    // Only the round, position, status and classification of a result are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               res_valid_i,
    input  zq_pkg::zq_result_t res_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  zq_pkg::zq_round_t  next_emit_i,
    output logic               discard_o,
    output logic               busy_o,

    // arrival masks from the tagger, placed by the kind and round of the token
    input logic                          close_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input zq_pkg::zq_close_t             close_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [MaskW-1:0] close_mask_i,

    // emitter reads, data one cycle after the request
    input  logic                                word_read_i,
    input  logic              [SlotW+WordW-1:0] word_addr_i,
    output logic              [      DataW-1:0] word_o,
    input  logic                                mask_read_i,
    input  logic              [      SlotW-1:0] mask_slot_i,
    output logic              [      MaskW-1:0] mask_o,
    input  zq_pkg::zq_round_t                   read_round_i,
    output logic                                read_lost_o,

    // start of a frame, for the count check
    input logic                                     start_valid_i,
    input zq_pkg::zq_round_t                        start_round_i,
    input logic              [zq_pkg::ZqCountW-1:0] start_arrived_i,

    input logic restart_i
);

  import zq_pkg::*;

  localparam int unsigned Slots = Cfg.round_slots;
  localparam int unsigned EntryW = $bits(zq_entry_t);
  localparam int unsigned LanesPerWord = 4;
  localparam int unsigned LaneW = $clog2(LanesPerWord);
  localparam int unsigned WordsPerSlot = 2 ** WordW;
  localparam int unsigned CycleW = ZqRoundW - SlotW;

  // RECORD STAGE
  logic record_valid_q;
  logic record_claim_q;
  zq_round_t record_round_q;
  logic [ZqPosW-1:0] record_position_q;
  zq_entry_t record_entry_q;

  logic in_frame;
  logic erased;
  zq_entry_t entry;

  assign in_frame = res_valid_i && (res_i.rec.status inside {ZqStNormal, ZqStOverrun});
  assign erased   = res_i.erasure | res_i.leak;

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
      record_position_q <= res_i.rec.position;
      record_entry_q <= entry;
    end
  end

  // DISCARD AND WRITE
  logic stale;
  logic write;
  logic [SlotW-1:0] write_slot;
  logic [LaneW-1:0] write_lane;
  logic [DataW-1:0] write_mask;

  assign stale = round_diff(record_round_q, next_emit_i) < 0;
  assign write = record_valid_q && !stale;
  assign discard_o = record_valid_q && stale;
  assign busy_o = record_valid_q || record_claim_q;
  assign write_slot = record_round_q[SlotW-1:0];
  assign write_lane = record_position_q[LaneW-1:0];

  always_comb begin
    write_mask = '0;
    write_mask[write_lane*EntryW+:EntryW] = '1;
  end

  zq_ram_1r1w #(
      .Depth(Slots * WordsPerSlot),
      .Width(DataW)
  ) u_entries (
      .clk_i  (clk_i),
      .we_i   (write),
      .waddr_i({write_slot, record_position_q[ZqPosW-1:LaneW]}),
      .wdata_i({LanesPerWord{record_entry_q}}),
      .wmask_i(write_mask),
      .re_i   (word_read_i),
      .raddr_i(word_addr_i),
      .rdata_o(word_o)
  );

  // ARRIVAL MASKS
  // The handover is registered to keep the input path off the slot tags.
  logic mask_write;
  zq_round_t mask_round_q;
  logic [MaskW-1:0] mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_write <= 1'b0;
    end else begin
      mask_write <= close_valid_i && (close_i.kind == ZqCloseRound);
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_valid_i) begin
      mask_round_q <= close_i.round;
      mask_q <= close_mask_i;
    end
  end

  zq_ram_1r1w #(
      .Depth(Slots),
      .Width(MaskW)
  ) u_masks (
      .clk_i  (clk_i),
      .we_i   (mask_write),
      .waddr_i(mask_round_q[SlotW-1:0]),
      .wdata_i(mask_q),
      .wmask_i('1),
      .re_i   (mask_read_i),
      .raddr_i(mask_slot_i),
      .rdata_o(mask_o)
  );

  // SLOT TAGS AND COUNTS
  // A record or a round's mask gives its slot to the later of the new round and the tag.
  // After a long skipped range a round 128 ahead can take the slot of a round that still
  // waits or is being read; the reader then sees the slot as lost. Late records of the
  // older round still write the RAM, which is harmless: the later round's own records
  // arrive after them, and its mask hides the rest. A slot is owned while its tag has not
  // been passed by the next round to emit. A tag keeps only the bits above the slot number.
  logic [CycleW-1:0] tag_q[Slots];
  logic [ZqCountW-1:0] count_q[Slots];
  logic [Slots-1:0] owned_q;

  // Claims are settled a cycle after their RAM write, off the write path.
  zq_round_t record_claim_round_q;
  logic mask_claim_q;
  zq_round_t mask_claim_round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_claim_q <= 1'b0;
      mask_claim_q   <= 1'b0;
    end else begin
      record_claim_q <= write;
      mask_claim_q   <= mask_write;
    end
  end

  always_ff @(posedge clk_i) begin
    record_claim_round_q <= record_round_q;
    mask_claim_round_q   <= mask_round_q;
  end

  logic [SlotW-1:0] record_slot;
  logic [SlotW-1:0] mask_slot;
  logic [CycleW-1:0] record_cycle;
  logic [CycleW-1:0] mask_cycle;
  logic [CycleW-1:0] record_tag;
  logic [CycleW-1:0] mask_tag;
  logic record_wins;
  logic mask_wins;
  logic record_takes;
  logic mask_takes;
  logic claim_record;
  logic claim_mask;

  assign record_slot = record_claim_round_q[SlotW-1:0];
  assign mask_slot = mask_claim_round_q[SlotW-1:0];
  assign record_cycle = record_claim_round_q[ZqRoundW-1:SlotW];
  assign mask_cycle = mask_claim_round_q[ZqRoundW-1:SlotW];
  assign record_tag = tag_q[record_slot];
  assign mask_tag = tag_q[mask_slot];
  assign record_wins = !owned_q[record_slot] || $signed(record_cycle - record_tag) >= 0;
  assign mask_wins = !owned_q[mask_slot] || $signed(mask_cycle - mask_tag) >= 0;

  assign record_takes = record_claim_q && record_wins;
  assign mask_takes = mask_claim_q && mask_wins;

  // A record and a mask for one slot in the same cycle: the later round keeps the tag. Either
  // claim leaves the slot owned, so the ownership skips this step.
  always_comb begin
    claim_record = record_takes;
    claim_mask   = mask_takes;
    if (claim_record && claim_mask && record_slot == mask_slot) begin
      if ($signed(mask_cycle - record_cycle) > 0) begin
        claim_record = 1'b0;
      end else if (mask_cycle != record_cycle) begin
        claim_mask = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else if (restart_i) begin
      owned_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if ((record_takes && record_slot == SlotW'(s)) || (mask_takes && mask_slot == SlotW'(s)))
        begin
          owned_q[s] <= 1'b1;
        end else if (round_diff({tag_q[s], SlotW'(s)}, next_emit_i) < 0) begin
          owned_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        tag_q[s]   <= '0;
        count_q[s] <= '0;
      end
    end else begin
      if (claim_mask && !(claim_record && record_slot == mask_slot) &&
          !(owned_q[mask_slot] && mask_tag == mask_cycle)) begin
        tag_q[mask_slot]   <= mask_cycle;
        count_q[mask_slot] <= '0;
      end
      if (claim_record) begin
        tag_q[record_slot] <= record_cycle;
        if (owned_q[record_slot] && record_tag == record_cycle) begin
          count_q[record_slot] <= count_q[record_slot] + ZqCountW'(1);
        end else begin
          count_q[record_slot] <= ZqCountW'(1);
        end
      end
    end
  end

  // LOST SLOT OF THE ROUND BEING READ
  // A claim still being settled counts too, since its RAM write is already visible.
  logic [SlotW-1:0] read_slot;
  logic [CycleW-1:0] read_cycle;
  logic record_pending_lost;
  logic mask_pending_lost;

  assign read_slot = read_round_i[SlotW-1:0];
  assign read_cycle = read_round_i[ZqRoundW-1:SlotW];
  assign record_pending_lost = record_claim_q && record_slot == read_slot &&
      record_cycle != read_cycle;
  assign mask_pending_lost = mask_claim_q && mask_slot == read_slot && mask_cycle != read_cycle;
  assign read_lost_o = tag_q[read_slot] != read_cycle || record_pending_lost || mask_pending_lost;

`ifndef SYNTHESIS
  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */
  logic [SlotW-1:0] start_slot;
  logic start_owned;
  logic start_pending;
  logic [ZqCountW-1:0] start_count;
  zq_round_t record_holder;
  zq_round_t mask_holder;
  zq_round_t record_later;
  zq_round_t mask_later;
  logic record_holder_open;
  logic mask_holder_open;
  logic record_meets;
  logic mask_meets;
  logic record_too_close;
  logic mask_too_close;
  logic count_wrong;
  logic late_record;

  assign start_slot = start_round_i[SlotW-1:0];
  assign start_owned = owned_q[start_slot] && tag_q[start_slot] == start_round_i[ZqRoundW-1:SlotW];
  assign start_pending = record_claim_q && record_claim_round_q == start_round_i;
  assign start_count = (start_owned ? count_q[start_slot] : '0) + ZqCountW'(start_pending);

  // Two unfinished rounds meet on a slot only when the later one is a slot cycle ahead.
  assign record_holder = {record_tag, record_slot};
  assign mask_holder = {mask_tag, mask_slot};
  assign record_later = $signed(
      record_cycle - record_tag
  ) > 0 ? record_claim_round_q : record_holder;
  assign mask_later = $signed(mask_cycle - mask_tag) > 0 ? mask_claim_round_q : mask_holder;
  assign record_holder_open = round_diff(record_holder, next_emit_i) >= 0;
  assign mask_holder_open = round_diff(mask_holder, next_emit_i) >= 0;
  assign record_meets = record_claim_q && owned_q[record_slot] && record_holder_open &&
      record_tag != record_cycle;
  assign mask_meets = mask_claim_q && owned_q[mask_slot] && mask_holder_open &&
      mask_tag != mask_cycle;
  assign record_too_close = round_diff(record_later, next_emit_i) < $signed(ZqRoundW'(Slots - 1));
  assign mask_too_close = round_diff(mask_later, next_emit_i) < $signed(ZqRoundW'(Slots - 1));

  assign count_wrong = start_valid_i && (start_owned || start_pending) &&
      start_count != start_arrived_i;
  assign late_record = write && word_read_i && record_round_q == read_round_i;

  a_slot_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(record_meets && record_too_close))
  else
    $error(
        "zq_round_buffer: round %0d takes slot %0d from round %0d",
        record_claim_round_q,
        record_slot,
        record_holder
    );

  a_mask_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(mask_meets && mask_too_close))
  else
    $error(
        "zq_round_buffer: mask of round %0d takes slot %0d from round %0d",
        mask_claim_round_q,
        mask_slot,
        mask_holder
    );

  a_start_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !count_wrong)
  else
    $error(
        "zq_round_buffer: round %0d starts with %0d entries, %0d arrived",
        start_round_i,
        start_count,
        start_arrived_i
    );

  a_no_late_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !late_record)
  else
    $error("zq_round_buffer: record for round %0d arrives while its frame is read", record_round_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
