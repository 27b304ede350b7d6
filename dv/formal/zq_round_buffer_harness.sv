// Round buffer of the ADC build at 4 slots of 2 words, under a model of the tagger and the queue.
module zq_round_buffer_harness
  import zq_pkg::*;
#(
    parameter int unsigned Slots = 4,
    parameter int unsigned Positions = 8,
    // properties of the slots and records (1), the owner round of a written record and the rule
    // for writes into free slots (4), arrivals and counts (2), abandoned records (3), or cover
    // points only (0)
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
    input zq_gen_t               res_gen_i,
    input logic      [SlotW-1:0] res_slot_i,
    input logic      [ PosW-1:0] res_position_i,
    input logic                  res_leak_i,
    input logic                  res_erasure_i,
    input zq_llr_t               res_llr_i,

    // handover or skip of the next rounds
    input logic                      close_valid_i,
    input logic                      close_skip_i,
    input zq_round_t                 close_last_i,     // last skipped round
    input logic      [ ZqCountW-1:0] close_arrived_i,
    input logic      [Positions-1:0] close_mask_i,

    // oldest round or skip leaving the queue
    input logic leave_valid_i,
    input logic skip_leave_i,

    // restart, with the new first round
    input logic      restart_i,
    input zq_round_t round_start_i,

    // emitter reads and the head token
    input logic                    word_read_i,
    input logic [SlotW+ZqPosW-3:0] word_addr_i,
    input logic                    mask_read_i,
    input logic [       SlotW-1:0] mask_slot_i,
    input logic [       SlotW-1:0] head_slot_i
);

  `include "zq_round_buffer_model.svh"

  localparam zq_cfg_t Cfg = '{
      build: ZqBuildAdc,
      channels: Positions,
      lanes: ZqCfgAdc.lanes,
      open_rounds: 1,
      held_rounds: Held,
      round_slots: Slots,
      frame_positions: Positions,
      max_depth: 1,
      out_fifo_depth: 4
  };

  // GENERATIONS, COUNTS AND LEFT ROUNDS
  // Tokens follow the tagger: each starts at the next round, and a skip starts the next
  // generation. Each slot also keeps the last round that left it.
  zq_gen_t generation_q;
  zq_gen_t owner_gen_q[Slots];
  logic [ZqCountW-1:0] owner_expected_q[Slots];
  logic [Slots-1:0] left_valid_q;
  zq_round_t left_round_q[Slots];
  zq_gen_t left_gen_q[Slots];
  logic [1:0] claims_q[Slots];

  always_comb begin
    close = '0;
    close.kind = close_skip_i ? ZqCloseSkip : ZqCloseRound;
    close.slot = ZqSlotW'(next_slot_q);
    close.round = next_round_q;
    close.last = close_skip_i ? close_last_i : next_round_q;
    close.final_round = 1'b0;
    close.arrived = close_skip_i ? '0 : close_arrived_i;
    close.generation = close_skip_i ? generation_q + zq_gen_t'(1) : generation_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_q <= '0;
      left_valid_q <= '0;
      for (int unsigned s = 0; s < Slots; s++) begin
        claims_q[s] <= '0;
      end
    end else if (restart_i) begin
      generation_q <= generation_q + zq_gen_t'(1);
      left_valid_q <= '0;
    end else begin
      if (close_valid_i) begin
        generation_q <= close.generation;
      end
      if (claim_in) begin
        owner_gen_q[next_slot_q] <= close.generation;
        owner_expected_q[next_slot_q] <= close.arrived;
        if (claims_q[next_slot_q] != 2'd3) begin
          claims_q[next_slot_q] <= claims_q[next_slot_q] + 2'd1;
        end
      end
      if (leave_valid_i) begin
        left_valid_q[leave_slot] <= 1'b1;
        left_round_q[leave_slot] <= owner_round_q[leave_slot];
        left_gen_q[leave_slot] <= owner_gen_q[leave_slot];
      end
    end
  end

  // Handover as the buffer takes it, one cycle later
  logic token_valid_q;
  logic token_skip_q;
  slot_t token_slot_q;
  logic [Slots-1:0] claiming;
  logic [Slots-1:0] held;  // owned as the buffer sees it

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= 1'b0;
    end else begin
      token_valid_q <= close_valid_i && !restart_i;
    end
  end

  always_ff @(posedge clk_i) begin
    token_skip_q <= close_skip_i;
    token_slot_q <= next_slot_q;
  end

  always_comb begin
    claiming = '0;
    claiming[token_slot_q] = token_valid_q && !token_skip_q;
  end
  assign held = owned_q & ~claiming;

  // RECORDS
  // A record of the current generation belongs to a round the tagger can still hold, at the slot
  // that round will take while it is free, to a round handed over and not yet left, or to the
  // last round that left its slot. Records of other generations are free. Each position of a
  // round is filled once.
  logic record_late;
  logic record_old;
  zq_round_t ahead;
  zq_result_t res;

  assign record_owner = owned_q[res_slot_i] && owner_round_q[res_slot_i] == res_round_i &&
      owner_gen_q[res_slot_i] == res_gen_i;
  assign ahead = res_round_i - next_round_q;
  assign record_next = res_gen_i == generation_q && ahead < zq_round_t'(Reach) &&
      res_slot_i == next_slot_q + slot_t'(ahead) && !owned_q[res_slot_i];
  assign record_late = left_valid_q[res_slot_i] && left_round_q[res_slot_i] == res_round_i &&
      left_gen_q[res_slot_i] == res_gen_i;
  assign record_old = res_gen_i != generation_q;

  always_comb begin
    res = '0;
    res.rec.round = res_round_i;
    res.rec.generation = res_gen_i;
    res.rec.slot = ZqSlotW'(res_slot_i);
    res.rec.position = ZqPosW'(res_position_i);
    res.rec.in_frame = res_in_frame_i;
    res.rec.status = ZqStNormal;
    res.leak = res_leak_i;
    res.erasure = res_erasure_i;
    res.llr = res_llr_i;
  end

  // INPUT RULES
  logic [1:0] record_recent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_recent_q <= '0;
    end else begin
      record_recent_q <= {record_recent_q[0], record};
    end
  end

  always_comb begin
    if (rst_ni) begin
      // a skip names its range forward
      assume (!(skip_in && round_diff(close_last_i, next_round_q) < 0));
      assume (close_arrived_i <= ZqCountW'(Positions));

      // the oldest round leaves once the buffer has taken it
      assume (!(leave_valid_i && !held[leave_slot]));

      // records
      assume (!(record && !(record_owner || record_next || record_late || record_old)));

      // a restart only while drained
      assume (!(restart_i && (close_valid_i || token_valid_q || record || record_recent_q != '0)));
    end
  end

  // DESIGN
  logic discard;
  zq_inc_t abandoned;
  /* verilator lint_off UNUSEDSIGNAL */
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
      .head_slot_i    (head_slot_i),
      .head_done_o    (head_done),
      .restart_i      (restart_i)
  );

  logic write;
  slot_t write_slot;
  logic [PosW-1:0] write_position;
  logic skip;

  assign write = u_buffer.write;
  assign write_slot = u_buffer.write_slot;
  assign write_position = u_buffer.write_position;
  assign skip = token_valid_q && token_skip_q;

  // RECORDS ON THEIR WAY
  logic [1:0] pipe_valid_q;
  logic [1:0] pipe_next_q;
  logic [1:0] pipe_plain_q;  // neither old nor late
  logic pipe_owner_q;  // of its slot's owner in its check cycle, which it does not leave in
  logic pipe_stale_q;
  logic pipe_wide_q;  // 2^16 or more rounds in flight in its check cycle
  zq_round_t pipe_round_q[2];
  zq_gen_t pipe_gen_q[2];
  slot_t pipe_slot_q[2];
  logic [PosW-1:0] pipe_position_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[0], record};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_next_q <= {pipe_next_q[0], record_next};
    pipe_plain_q <= {pipe_plain_q[0], record_owner || record_next};
    pipe_round_q[1] <= pipe_round_q[0];
    pipe_gen_q[1] <= pipe_gen_q[0];
    pipe_slot_q[1] <= pipe_slot_q[0];
    pipe_position_q[1] <= pipe_position_q[0];
    pipe_round_q[0] <= res_round_i;
    pipe_gen_q[0] <= res_gen_i;
    pipe_slot_q[0] <= res_slot_i;
    pipe_position_q[0] <= res_position_i;
  end

  // A record is checked in the cycle after it arrives, against the owner the buffer sees then,
  // which includes a round handed over as the record arrived.
  logic check_owner;

  assign check_owner = owned_q[pipe_slot_q[0]] &&
      owner_round_q[pipe_slot_q[0]] == pipe_round_q[0] &&
      owner_gen_q[pipe_slot_q[0]] == pipe_gen_q[0] &&
      !(leave_valid_i && leave_slot == pipe_slot_q[0]);

  always_ff @(posedge clk_i) begin
    pipe_owner_q <= check_owner;
    pipe_stale_q <= u_buffer.stale;
    pipe_wide_q  <= span_q >= Wrap;
  end

  // ARRIVALS
  // One bit per slot and position, set by a write and cleared when the slot's round leaves, or
  // at a skip while the slot has no owner. A clear wins over a write in the same cycle.
  logic [Slots-1:0][Positions-1:0] arrived_q;
  logic [Slots-1:0] done_q;
  logic [15:0] held_records;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      done_q <= '0;
    end else if (restart_i) begin
      arrived_q <= '0;
      done_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if ((leave_valid_i && leave_slot == slot_t'(s)) || (skip && !held[s])) begin
          arrived_q[s] <= '0;
        end else if (write && write_slot == slot_t'(s)) begin
          arrived_q[s][write_position] <= 1'b1;
        end
        done_q[s] <= held[s] && ZqCountW'(ones(arrived_q[s])) == owner_expected_q[s];
      end
    end
  end

  always_comb begin
    held_records = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (!held[s]) begin
        held_records = held_records + 16'(ones(arrived_q[s]));
      end
    end
  end

  // Records abandoned by a skip, counted in the next cycle
  logic skip_q;
  logic [15:0] abandoned_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= 1'b0;
      abandoned_expected_q <= '0;
    end else begin
      skip_q <= skip && !restart_i;
      abandoned_expected_q <= held_records + 16'(write && !held[write_slot]);
    end
  end

  // Mask read of an owned slot
  assign mask_known = held[mask_slot_i];

  // PROPERTIES
  always_comb begin
    if (rst_ni && Part == 1) begin
      // a slot holds the round handed over to it until the round leaves
      for (int unsigned s = 0; s < Slots; s++) begin
        assert (u_buffer.g_adc.owned_q[s] == held[s]);
        if (held[s]) begin
          assert (u_buffer.g_adc.owner_round_q[s] == owner_round_q[s]);
          assert (u_buffer.g_adc.owner_gen_q[s] == owner_gen_q[s]);
          assert (u_buffer.g_adc.expected_q[s] == owner_expected_q[s]);
        end
      end

      // every record is written or discarded, at its own slot and position
      assert ((write || discard) == pipe_valid_q[1]);
      assert (!(write && discard));
      if (write) begin
        assert (write_slot == pipe_slot_q[1] && write_position == pipe_position_q[1]);
        if (owned_q[write_slot]) begin
          assert (owner_gen_q[write_slot] == pipe_gen_q[1]);
        end
      end

      // a record of its slot's owner is written, unless the round leaves in its check cycle
      if (pipe_valid_q[1] && pipe_owner_q) begin
        assert (write);
      end
    end

    // A written record belongs to its slot's owner, or the slot has no owner and the record
    // belongs to the next round to take it. Bounded only, as abc pdr did not finish these two.
    if (rst_ni && Part == 4 && write) begin
      if (owned_q[write_slot]) begin
        assert (owner_round_q[write_slot] == pipe_round_q[1]);
      end else begin
        assert (pipe_next_q[1]);
      end
    end

    if (rst_ni && Part == 3) begin
      assert (skip_q ? abandoned == abandoned_expected_q : abandoned == '0);
    end

    if (rst_ni && Part == 2) begin
      // each arrival once, and the slot counts and the head flag follow the arrivals
      if (write) begin
        assert (!arrived_q[write_slot][write_position]);
      end
      for (int unsigned s = 0; s < Slots; s++) begin
        assert (u_buffer.g_adc.count_q[s] == ZqCountW'(ones(arrived_q[s])));
      end
      assert (head_done == done_q[head_slot_i]);
    end
  end

  // COVER POINTS
  always_comb begin
    if (rst_ni && Part == 0) begin
      cover (leave_valid_i);
      cover (skip_leave_i && taken_q != '0);
      cover (discard && pipe_valid_q[1] && !pipe_plain_q[1] && pipe_gen_q[1] != generation_q);
      cover (discard && pipe_valid_q[1] && !pipe_plain_q[1] && pipe_gen_q[1] == generation_q);
      cover (claim_in && claims_q[next_slot_q] == 2'd2);
      cover (held == '1);
      cover (skip_q && abandoned != '0);
      cover (head_done && held[head_slot_i] && owner_expected_q[head_slot_i] != '0);

      // 2^16 or more rounds in flight, and a record of a round handed over is kept though
      // the buffer's range calls it stale
      cover (write && pipe_owner_q && pipe_stale_q && pipe_wide_q);
    end
  end

endmodule
