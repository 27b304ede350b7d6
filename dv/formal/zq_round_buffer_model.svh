// Tagger and queue model of the round buffer harnesses, included in the body of each.
  localparam int unsigned MaskW = 2 ** ZqPosW;
  localparam int unsigned DataW = 4 * $bits(zq_entry_t);
  localparam int unsigned CountW = $clog2(Positions + 1);
  localparam int unsigned TakenW = $clog2(Slots + 1);
  localparam int unsigned Held = 1;
  localparam int unsigned Reach = 2 * Held;  // rounds the tagger can still hold

  typedef logic [SlotW-1:0] slot_t;

  function automatic logic [CountW-1:0] ones(logic [Positions-1:0] bits);
    logic [CountW-1:0] total;
    total = '0;
    for (int unsigned p = 0; p < Positions; p++) begin
      total = total + CountW'(bits[p]);
    end
    return total;
  endfunction

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // TAGGER AND QUEUE MODEL
  // A round token takes the next slot, and a skip keeps it for the first round after its range.
  // Rounds and skips leave the queue in handover order, and the next round to emit follows the
  // last round or skip range that left. The harness fills in the token's count and generation.
  zq_round_t next_round_q;
  slot_t next_slot_q;
  slot_t oldest_q;
  logic [TakenW-1:0] taken_q;
  zq_round_t next_emit_q;

  logic [Slots-1:0] owned_q;
  zq_round_t owner_round_q[Slots];
  logic [Positions-1:0] owner_mask_q[Slots];

  // Skips waiting, front first, each with the rounds handed over ahead of it
  logic [1:0] skip_valid_q;
  zq_round_t skip_last_q[2];
  logic [TakenW-1:0] skip_ahead_q[2];
  logic [1:0] skip_kept_valid;
  zq_round_t skip_kept_last[2];
  logic [TakenW-1:0] skip_kept_ahead[2];
  logic skip_front;
  logic [TakenW-1:0] taken_left;

  logic claim_in;
  logic skip_in;
  zq_close_t close;
  logic [MaskW-1:0] close_mask;
  slot_t leave_slot;

  assign claim_in = close_valid_i && !close_skip_i;
  assign skip_in = close_valid_i && close_skip_i;
  assign leave_slot = oldest_q;
  assign skip_front = skip_valid_q[0] && skip_ahead_q[0] == '0;
  assign taken_left = taken_q - TakenW'(leave_valid_i);
  assign close_mask = close_skip_i ? '0 : MaskW'(close_mask_i);

  // skips after this cycle's departures
  always_comb begin
    skip_kept_valid = skip_leave_i ? {1'b0, skip_valid_q[1]} : skip_valid_q;
    skip_kept_last[0] = skip_leave_i ? skip_last_q[1] : skip_last_q[0];
    skip_kept_last[1] = skip_last_q[1];
    skip_kept_ahead[0] = skip_leave_i ? skip_ahead_q[1] : skip_ahead_q[0];
    skip_kept_ahead[1] = skip_ahead_q[1];
    for (int unsigned k = 0; k < 2; k++) begin
      if (leave_valid_i && skip_kept_ahead[k] != '0) begin
        skip_kept_ahead[k] = skip_kept_ahead[k] - TakenW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_round_q <= '0;
      next_slot_q <= '0;
      oldest_q <= '0;
      taken_q <= '0;
      next_emit_q <= '0;
      owned_q <= '0;
      skip_valid_q <= '0;
    end else if (restart_i) begin
      next_round_q <= round_start_i;
      next_slot_q <= '0;
      oldest_q <= '0;
      taken_q <= '0;
      next_emit_q <= round_start_i;
      owned_q <= '0;
      skip_valid_q <= '0;
    end else begin
      if (close_valid_i) begin
        next_round_q <= close.last + zq_round_t'(1);
      end
      if (claim_in) begin
        next_slot_q <= next_slot_q + slot_t'(1);
        owned_q[next_slot_q] <= 1'b1;
        owner_round_q[next_slot_q] <= close.round;
        owner_mask_q[next_slot_q] <= close_mask_i;
      end
      if (leave_valid_i) begin
        oldest_q <= oldest_q + slot_t'(1);
        next_emit_q <= owner_round_q[leave_slot] + zq_round_t'(1);
        if (!(claim_in && next_slot_q == leave_slot)) begin
          owned_q[leave_slot] <= 1'b0;
        end
      end
      if (skip_leave_i) begin
        next_emit_q <= skip_last_q[0] + zq_round_t'(1);
      end
      taken_q <= taken_left + TakenW'(claim_in);

      // skips in order, each counting the rounds still ahead of it
      skip_valid_q <= skip_kept_valid;
      skip_last_q <= skip_kept_last;
      skip_ahead_q <= skip_kept_ahead;
      if (skip_in) begin
        skip_valid_q[skip_kept_valid[0]] <= 1'b1;
        skip_last_q[skip_kept_valid[0]]  <= close_last_i;
        skip_ahead_q[skip_kept_valid[0]] <= taken_left;
      end
    end
  end

  // ROUNDS IN FLIGHT
  // From the next round to emit to the end of the newest handover, counted without wrapping. A
  // skip covers at most 2^15 rounds, so each step fits the round width.
  localparam int unsigned SpanW = ZqRoundW + 2;
  localparam logic [SpanW-1:0] Wrap = SpanW'(1) << ZqRoundW;

  zq_round_t span_in;
  zq_round_t span_out;
  logic [SpanW-1:0] span_q;

  assign span_in = close_valid_i ? close.last + zq_round_t'(1) - next_round_q : '0;
  assign span_out = skip_leave_i ? skip_last_q[0] + zq_round_t'(1) - next_emit_q :
      zq_round_t'(leave_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_q <= '0;
    end else if (restart_i) begin
      span_q <= '0;
    end else begin
      span_q <= span_q + SpanW'(span_in) - SpanW'(span_out);
    end
  end

  // POSITIONS SENT
  // A record of a round handed over or still held by the tagger marks its position. The marks of
  // a slot are cleared when its round leaves, or at a skip while the slot has no owner.
  logic record;
  logic record_owner;
  logic record_next;
  logic [Slots-1:0][Positions-1:0] sent_q;

  assign record = rst_ni && res_valid_i && res_in_frame_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (restart_i) begin
      sent_q <= '0;
    end else begin
      if (record && (record_owner || record_next)) begin
        sent_q[res_slot_i][res_position_i] <= 1'b1;
      end
      for (int unsigned s = 0; s < Slots; s++) begin
        if (skip_in && !owned_q[s]) begin
          sent_q[s] <= '0;
        end
      end
      if (leave_valid_i) begin
        sent_q[leave_slot] <= '0;
      end
    end
  end

  // INPUT RULES SHARED BY BOTH BUILDS
  always_comb begin
    if (rst_ni) begin
      assume (!(claim_in && owned_q[next_slot_q] && !(leave_valid_i && leave_slot == next_slot_q)));
      assume (!(skip_in && skip_kept_valid[1]));
      assume (!(leave_valid_i && (taken_q == '0 || skip_front)));
      assume (!(skip_leave_i && (!skip_front || leave_valid_i)));
      assume (!(record && (record_owner || record_next) && sent_q[res_slot_i][res_position_i]));
    end
  end

  // MASK READS
  // A read of a slot whose mask is known to the harness returns the mask handed over with its
  // round. The harness decides when the mask is known.
  logic [MaskW-1:0] mask;
  logic mask_known;
  logic mask_check_q;
  logic [Positions-1:0] mask_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_check_q <= 1'b0;
    end else begin
      mask_check_q <= mask_read_i && mask_known;
    end
  end

  always_ff @(posedge clk_i) begin
    mask_expected_q <= owner_mask_q[mask_slot_i];
  end

  always_comb begin
    if (rst_ni && Part == 1 && mask_check_q) begin
      assert (mask == MaskW'(mask_expected_q));
    end
  end
