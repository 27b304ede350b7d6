// Epoch controller with a bank user that takes banks by the round rule and holds them a while.
module zq_swap_harness
  import zq_pkg::*;
#(
    parameter int unsigned Hold  = 1,    // cycles a taken bank stays in use, at most
    parameter int unsigned Bound = 1,    // completion bound, in cycles after X
    parameter bit          Iq    = 1'b1  // IQ build: a classified record reads its bank next cycle
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      swap_req_i,
    input logic      restart_i,
    input logic      newest_valid_i,
    input zq_round_t newest_round_i,
    input zq_round_t base_i,

    // a record (IQ) or trigger (ADC) taking its bank, and how long it keeps the bank
    input logic                           take_i,
    input zq_round_t                      take_round_i,
    input logic      [$clog2(Hold+1)-1:0] take_hold_i,

    // firmware parameter access, refused by the register file while a swap is pending
    input logic fw_req_i,

    input zq_round_t probe_round_i
);

  localparam int unsigned Banks = 2;
  localparam int unsigned HoldW = $clog2(Hold + 1);
  localparam int unsigned DrainW = $clog2(Bound + 2);

  // RESET AND FREE CONSTANTS
  logic started_q = 1'b0;
  zq_round_t probe_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    probe_q   <= probe_round_i;
  end

  // DESIGN
  logic active_bank;
  logic swap_pending;
  logic swap_reached;
  zq_round_t r_swap;
  logic swap_done;
  /* verilator lint_off UNUSEDSIGNAL */
  zq_counter_inc_t counter_inc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic bank_select_valid;
  logic bank_select;
  logic [Banks-1:0] bank_busy;

  zq_epoch u_epoch (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .swap_req_i         (swap_req_i),
      .restart_i          (restart_i),
      .newest_valid_i     (newest_valid_i),
      .newest_round_i     (newest_round_i),
      .base_i             (base_i),
      .bank_select_valid_i(bank_select_valid),
      .bank_select_i      (bank_select),
      .bank_busy_i        (bank_busy),
      .active_bank_o      (active_bank),
      .swap_pending_o     (swap_pending),
      .swap_reached_o     (swap_reached),
      .r_swap_o           (r_swap),
      .swap_done_o        (swap_done),
      .counter_inc_o      (counter_inc)
  );

  // BANK USER
  // The bank and the swap-late verdict come from the package rule, as in the tagger and the
  // trigger selection. Each bank's use ends when its longest holder lets go.
  logic take_bank;
  logic take_late;
  logic [Banks-1:0][HoldW-1:0] left_q;
  logic [Banks-1:0][HoldW-1:0] left_next;

  assign take_bank = bank_for_round(active_bank, swap_pending, r_swap, take_round_i);
  assign take_late = swap_late_for_round(swap_reached, r_swap, take_round_i);
  assign bank_select_valid = take_i && !take_late;
  assign bank_select = take_bank;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      left_next[b] = (left_q[b] != '0) ? left_q[b] - HoldW'(1) : '0;
      if (bank_select_valid && take_bank == 1'(b) && take_hold_i > left_next[b]) begin
        left_next[b] = take_hold_i;
      end
      bank_busy[b] = left_q[b] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
    end else begin
      left_q <= left_next;
    end
  end

  // INPUT RULES
  // A request is refused while a swap is pending, restart comes only when drained, and
  // firmware reaches the parameters only with no swap pending.
  always_comb begin
    assume (rst_ni == started_q);
    assume (take_hold_i >= HoldW'(1) && take_hold_i <= HoldW'(Hold));
    if (Iq) begin
      assume (take_hold_i == HoldW'(1));
    end
    if (started_q) begin
      assume (probe_round_i == probe_q);
    end
    assume (!(swap_req_i && swap_pending));
    assume (!(swap_req_i && restart_i));
    assume (!(restart_i && (take_i || bank_busy != '0)));
    assume (!(fw_req_i && swap_pending));
  end

  // HARNESS STATE
  // The bank the pending swap leaves, the bank first taken by the probe round while it is
  // pending, and the cycles since the round condition first held (X).
  logic request;
  logic old_q;
  logic probe_seen_q;
  logic probe_bank_q;
  logic [DrainW-1:0] drain_q;

  logic swap_done_now;

  assign request = swap_req_i && !swap_pending;
  assign swap_done_now = u_epoch.complete_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_q <= 1'b0;
      probe_seen_q <= 1'b0;
      probe_bank_q <= 1'b0;
      drain_q <= '0;
    end else begin
      if (request) begin
        old_q <= active_bank;
      end
      if (request || !swap_pending) begin
        probe_seen_q <= 1'b0;
      end else if (take_i && take_round_i == probe_q) begin
        probe_seen_q <= 1'b1;
        probe_bank_q <= take_bank;
      end
      if (!swap_pending || request) begin
        drain_q <= '0;
      end else if ((swap_reached || drain_q != '0) && drain_q <= DrainW'(Bound)) begin
        drain_q <= drain_q + DrainW'(1);
      end
    end
  end

  // COVERED CASES
  // Banks taken by records of the pending swap, and a swap completing after both were taken.
  logic [Banks-1:0] taken_q;
  logic both_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      both_busy_q <= 1'b0;
    end else if (!swap_pending || request) begin
      taken_q <= '0;
      both_busy_q <= 1'b0;
    end else begin
      if (bank_select_valid) begin
        taken_q[take_bank] <= 1'b1;
      end
      if (bank_busy == '1) begin
        both_busy_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_swap_both_banks : cover (swap_pending && !restart_i && swap_done_now && taken_q == '1);
      c_swap_late : cover (swap_pending && take_i && take_late);
      c_swap_restart : cover (swap_pending && restart_i);
      if (!Iq) begin
        c_swap_both_busy : cover (swap_pending && swap_done_now && both_busy_q);
      end
    end
  end

  // PROPERTIES
  logic below;

  assign below = round_diff(take_round_i, r_swap) < 0;

  always_comb begin
    if (rst_ni) begin
      // The bank of a pending swap's record is a function of its round.
      if (swap_pending && probe_seen_q && take_i && take_round_i == probe_q) begin
        assert (take_bank == probe_bank_q);
      end

      // Below R_swap the old bank, at or above the new one, and swap-late records use none.
      if (swap_pending && take_i) begin
        assert (take_bank == (below ? old_q : !old_q));
        assert (!(bank_select_valid && below && swap_reached));
      end

      // Nothing in use of the bank that firmware can reach
      if (!swap_pending) begin
        assert (!bank_busy[!active_bank]);
      end
      if (fw_req_i) begin
        assert (!bank_busy[!active_bank]);
      end

      // Induction helpers
      if (swap_pending) begin
        assert (old_q == active_bank);
      end
      if (swap_pending && probe_seen_q) begin
        assert (probe_bank_q == ((round_diff(probe_q, r_swap) < 0) ? old_q : !old_q));
      end
      if (swap_reached) begin
        assert (32'(drain_q) + 32'(left_q[old_q]) <= 32'(Bound));
      end

      // Once the round condition holds it is kept, and the swap completes within the bound.
      if (swap_pending && drain_q != '0) begin
        assert (swap_reached);
      end
      if (swap_pending) begin
        assert (drain_q <= DrainW'(Bound));
      end
    end
  end

endmodule
