// Round buffer of the IQ build at 4 slots of 2 words, under a model of the tagger and the queue.
module zq_round_buffer_iq_harness
  import zq_pkg::*;
#(
    parameter int unsigned Slots = 4,
    parameter int unsigned Positions = 8,
    // properties of the slots, records and masks (1), the records kept and the waiting head
    // round (2), or cover points only (0)
    parameter int unsigned Part = 0,
    localparam int unsigned SlotW = $clog2(Slots),
    localparam int unsigned PosW = $clog2(Positions)
) (
    input logic clk_i,
    input logic rst_ni,

    // record from the lane
    input logic                  res_valid_i,
    input logic                  res_in_frame_i,
    input zq_round_t             res_round_i,
    input logic      [SlotW-1:0] res_slot_i,
    input logic      [ PosW-1:0] res_position_i,
    input logic                  res_leak_i,
    input logic                  res_erasure_i,
    input zq_llr_t               res_llr_i,

    // handover or skip of the next rounds
    input logic                      close_valid_i,
    input logic                      close_skip_i,
    input zq_round_t                 close_last_i,   // last skipped round
    input logic      [Positions-1:0] close_mask_i,

    // oldest round or skip leaving the queue
    input logic leave_valid_i,
    input logic skip_leave_i,

    // restart, with the new first round
    input logic      restart_i,
    input zq_round_t round_start_i,

    // emitter reads
    input logic                    word_read_i,
    input logic [SlotW+ZqPosW-3:0] word_addr_i,
    input logic                    mask_read_i,
    input logic [       SlotW-1:0] mask_slot_i
);

  // Records of a round reach the buffer until 2 cycles after its handover, and the queue takes
  // the round from 4 cycles after it. In the chip these are 19 and 21 cycles.
  localparam logic [1:0] LastRecordAge = 2'd1;
  localparam logic [1:0] WaitAge = 2'd3;

  `include "zq_round_buffer_model.svh"

  localparam zq_cfg_t Cfg = '{
      build: ZqBuildIq,
      channels: Positions,
      lanes: ZqCfgIq.lanes,
      open_rounds: 1,
      held_rounds: Held,
      round_slots: Slots,
      frame_positions: Positions,
      max_depth: 1,
      out_fifo_depth: 4
  };

  // AGE OF EACH HANDOVER
  logic [1:0] age_q[Slots];  // cycles since the handover, less one, saturating

  always_comb begin
    close = '0;
    close.kind = close_skip_i ? ZqCloseSkip : ZqCloseRound;
    close.slot = ZqSlotW'(next_slot_q);
    close.round = next_round_q;
    close.last = close_skip_i ? close_last_i : next_round_q;
    close.final_round = 1'b0;
    close.arrived = close_skip_i ? '0 : ZqCountW'(ones(close_mask_i));
    close.generation = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        age_q[s] <= '0;
      end
    end else if (!restart_i) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (owned_q[s] && age_q[s] != WaitAge) begin
          age_q[s] <= age_q[s] + 2'd1;
        end
      end
      if (claim_in) begin
        age_q[next_slot_q] <= '0;
      end
    end
  end

  // RECORDS
  // A record fills a position of a round handed over until 2 cycles after its handover, or of a
  // round the tagger can still hold, at the slot that round will take while it is free. Records
  // of the rounds that a skip abandoned may still come, also after later skips, at the slots
  // those rounds would have taken. They come before any record of a later round, a round that a
  // later skip abandoned included. The harness follows the two latest skips since such a record.
  // Each position of a round is filled once, and the arrival mask of a round names exactly the
  // positions its records fill.
  localparam int unsigned Skips = 2;

  logic record_abandoned;
  logic record_earlier;  // of a round abandoned by a skip before the latest
  zq_round_t ahead;
  zq_round_t behind[Skips];
  logic [Skips-1:0] abandoned_by;
  logic [Positions-1:0] sent_before;
  logic [Skips-1:0] abandon_open_q;  // oldest first
  zq_round_t abandon_round_q[Skips];
  slot_t abandon_slot_q[Skips];
  logic [Slots-1:0] fresh_q[Skips];  // handed over since that skip
  zq_result_t res;

  assign record_owner = owned_q[res_slot_i] && owner_round_q[res_slot_i] == res_round_i &&
      age_q[res_slot_i] <= LastRecordAge && owner_mask_q[res_slot_i][res_position_i];
  assign ahead = res_round_i - next_round_q;
  assign record_next = ahead < zq_round_t'(Reach) && res_slot_i == next_slot_q + slot_t'(ahead) &&
      !owned_q[res_slot_i];

  always_comb begin
    for (int unsigned k = 0; k < Skips; k++) begin
      behind[k] = res_round_i - abandon_round_q[k];
      abandoned_by[k] = abandon_open_q[k] && behind[k] < zq_round_t'(Reach) &&
          res_slot_i == abandon_slot_q[k] + slot_t'(behind[k]) &&
          (!owned_q[res_slot_i] || fresh_q[k][res_slot_i]);
    end
  end

  assign record_abandoned = abandoned_by != '0;
  assign record_earlier = abandoned_by[0] && abandon_open_q[1];
  assign sent_before = (leave_valid_i && leave_slot == next_slot_q) ? '0 : sent_q[next_slot_q];

  always_comb begin
    res = '0;
    res.rec.round = res_round_i;
    res.rec.slot = ZqSlotW'(res_slot_i);
    res.rec.position = ZqPosW'(res_position_i);
    res.rec.in_frame = res_in_frame_i;
    res.rec.status = res_in_frame_i ? ZqStNormal : ZqStLate;
    res.leak = res_leak_i;
    res.erasure = res_erasure_i;
    res.llr = res_llr_i;
  end

  // A record of a later round ends the skips before it. A new skip drops the oldest when both
  // are open, and the harness then sends no more records of that skip's rounds.
  logic [Skips-1:0] open_left;

  always_comb begin
    open_left = abandon_open_q;
    if (record) begin
      for (int unsigned k = 0; k < Skips; k++) begin
        if (record_next || (record_owner && fresh_q[k][res_slot_i]) ||
            (abandoned_by >> (k + 1)) != '0) begin
          open_left[k] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abandon_open_q <= '0;
      for (int unsigned k = 0; k < Skips; k++) begin
        fresh_q[k] <= '0;
      end
    end else if (restart_i) begin
      abandon_open_q <= '0;
    end else begin
      abandon_open_q <= open_left;
      if (claim_in) begin
        for (int unsigned k = 0; k < Skips; k++) begin
          fresh_q[k][next_slot_q] <= 1'b1;
        end
      end
      if (skip_in) begin
        abandon_open_q <= {1'b1, open_left[1]};
        if (open_left[1]) begin
          abandon_round_q[0] <= abandon_round_q[1];
          abandon_slot_q[0] <= abandon_slot_q[1];
          fresh_q[0] <= fresh_q[1];
        end
        abandon_round_q[1] <= next_round_q;
        abandon_slot_q[1] <= next_slot_q;
        fresh_q[1] <= '0;
      end
    end
  end

  // INPUT RULES
  logic record_recent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_recent_q <= 1'b0;
    end else begin
      record_recent_q <= record;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // A round token's mask holds the positions filled so far, and a skip covers every round
      // the tagger can hold.
      assume (!(claim_in && (sent_before & ~close_mask_i) != '0));
      assume (!(skip_in && int'(round_diff(close_last_i, next_round_q)) < int'(Reach) - 1));

      // the oldest round leaves once it waits
      assume (!(leave_valid_i && (!owned_q[leave_slot] || age_q[leave_slot] != WaitAge)));

      // records
      assume (!(record && !(record_owner || record_next || record_abandoned)));
      assume (!(record && (record_owner || record_next) && record_abandoned));
      assume (!(record && record_next && claim_in && ahead == '0 && !close_mask_i[res_position_i]));
      for (int unsigned s = 0; s < Slots; s++) begin
        assume (!(owned_q[s] && age_q[s] > LastRecordAge && sent_q[s] != owner_mask_q[s]));
      end

      // a restart only while drained
      assume (!(restart_i && (close_valid_i || record || record_recent_q)));
    end
  end

  // DESIGN
  logic discard;
  /* verilator lint_off UNUSEDSIGNAL */
  zq_inc_t abandoned;
  logic busy;
  logic [DataW-1:0] word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_done;

  zq_round_buffer #(
      .Cfg(Cfg)
  ) u_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .res_valid_i    (res_valid_i),
      .res_i          (res),
      .next_emit_i    (next_emit_q),
      .discard_o      (discard),
      .abandoned_o    (abandoned),
      .busy_o         (busy),
      .close_valid_i  (close_valid_i),
      .close_i        (close),
      .close_mask_i   (close_mask),
      .word_read_i    (word_read_i),
      .word_addr_i    (word_addr_i),
      .word_o         (word),
      .mask_read_i    (mask_read_i),
      .mask_slot_i    (mask_slot_i),
      .mask_o         (mask),
      .read_round_i   ('0),
      .read_busy_i    (1'b0),
      .start_valid_i  (1'b0),
      .start_round_i  ('0),
      .start_slot_i   ('0),
      .start_arrived_i('0),
      .leave_valid_i  (leave_valid_i),
      .leave_slot_i   (leave_slot),
      .head_slot_i    (oldest_q),
      .head_done_o    (head_done),
      .restart_i      (restart_i)
  );

  logic write;
  slot_t write_slot;
  logic [PosW-1:0] write_position;

  assign write = u_buffer.write;
  assign write_slot = u_buffer.write_slot;
  assign write_position = u_buffer.write_position;

  // RECORDS ON THEIR WAY
  // A record of a round the tagger could still hold is abandoned when a skip comes before it
  // is written.
  logic pipe_valid_q;
  logic pipe_handed_q;
  logic pipe_own_q;
  logic pipe_abandoned_q;
  logic pipe_earlier_q;
  zq_round_t pipe_round_q;
  slot_t pipe_slot_q;
  logic [PosW-1:0] pipe_position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= 1'b0;
    end else begin
      pipe_valid_q <= record;
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_handed_q <= record_owner;
    pipe_own_q <= record_owner || record_next;
    pipe_abandoned_q <= record_abandoned || (record_next && skip_in);
    pipe_earlier_q <= record && record_earlier;
    pipe_round_q <= res_round_i;
    pipe_slot_q <= res_slot_i;
    pipe_position_q <= res_position_i;
  end

  // ARRIVALS
  // One bit per slot and position, set by a write of the slot's own round and cleared when the
  // round leaves, or at a skip while the slot has no owner. A clear wins over a write in the
  // same cycle.
  logic [Slots-1:0][Positions-1:0] arrived_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else if (restart_i) begin
      arrived_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if ((leave_valid_i && leave_slot == slot_t'(s)) || (skip_in && !owned_q[s])) begin
          arrived_q[s] <= '0;
        end else if (write && write_slot == slot_t'(s) && pipe_own_q && !pipe_abandoned_q) begin
          arrived_q[s][write_position] <= 1'b1;
        end
      end
    end
  end

  // Mask read of a slot whose mask has been written
  assign mask_known = owned_q[mask_slot_i] && age_q[mask_slot_i] != '0;

  logic head_waits;

  assign head_waits = taken_q != '0 && owned_q[oldest_q] && age_q[oldest_q] == WaitAge &&
      !skip_front;

  // PROPERTIES
  always_comb begin
    if (rst_ni && Part == 1) begin
      // every record is written or discarded, and a written one lands at its own slot and position
      assert ((write || discard) == pipe_valid_q);
      assert (!(write && discard));
      if (write) begin
        assert (write_slot == pipe_slot_q && write_position == pipe_position_q);
      end

      // A record of a round that is handed over or still held by the tagger lands on no arrival,
      // in a slot that no other round holds. A record of an abandoned round finds no arrival there.
      if (pipe_valid_q && pipe_own_q && !pipe_abandoned_q) begin
        assert (!arrived_q[pipe_slot_q][pipe_position_q]);
        if (owned_q[pipe_slot_q]) begin
          assert (owner_round_q[pipe_slot_q] == pipe_round_q);
        end
      end
      if (write && !(pipe_own_q && !pipe_abandoned_q)) begin
        assert (!arrived_q[write_slot][write_position]);
      end

      // a waiting head round has its flag raised
      if (head_waits) begin
        assert (head_done);
      end
    end

    // A record of a round that is handed over or still held by the tagger is written, and a
    // waiting head round has every record it counted. Bounded only, as abc pdr did not finish
    // these two.
    if (rst_ni && Part == 2) begin
      if (pipe_valid_q && pipe_own_q && !pipe_abandoned_q) begin
        assert (write);
      end
      if (head_waits) begin
        assert (arrived_q[oldest_q] == owner_mask_q[oldest_q]);
      end
    end
  end

  // COVER POINTS
  always_comb begin
    if (rst_ni && Part == 0) begin
      cover (leave_valid_i && owner_mask_q[leave_slot] != '0);
      cover (head_waits && head_done && arrived_q[oldest_q] != '0);
      cover (discard);
      cover (skip_leave_i && leave_valid_i == 1'b0 && taken_q != '0);
      cover (write && pipe_abandoned_q && owned_q[write_slot]);
      cover (write && pipe_earlier_q);

      // 2^16 or more rounds in flight, and a record of a round handed over is kept though
      // the buffer's range calls it stale
      cover (write && pipe_handed_q && u_buffer.stale && span_q >= Wrap);
    end
  end

endmodule
