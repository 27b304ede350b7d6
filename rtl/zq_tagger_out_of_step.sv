// Per-feedline count of consecutive stray lead entries, which sets OUT_OF_STEP in the ADC build.
module zq_tagger_out_of_step
  import zq_pkg::*;
#(
    localparam int unsigned Feedlines = ZqFeedlines,
    localparam int unsigned CountW = $clog2(ZqOutOfStepLeads + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 restart_i,
    // lead entry of the decide stage, its feedline one-hot, and LATE or OUT_OF_RANGE by the rules
    input  logic                 lead_valid_i,
    input  logic [Feedlines-1:0] feedline_i,
    input  logic                 stray_i,
    input  logic [Feedlines-1:0] clear_i,       // OUT_OF_STEP bits written with 1
    output logic [Feedlines-1:0] set_o          // in the cycle the register file sees clear_i
);

  typedef logic [CountW-1:0] count_t;

  localparam count_t CountSet = count_t'(ZqOutOfStepLeads);
  localparam count_t CountLast = count_t'(ZqOutOfStepLeads - 1);

  logic   [Feedlines-1:0] stray_q;
  logic   [Feedlines-1:0] in_step_q;
  count_t [Feedlines-1:0] count_q;
  logic   [Feedlines-1:0] set;

  // LEAD ENTRIES
  // Registered off the decide stage, so that the count moves at the edge that moves the bit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_q   <= '0;
      in_step_q <= '0;
    end else begin
      stray_q   <= {Feedlines{lead_valid_i && stray_i}} & feedline_i;
      in_step_q <= {Feedlines{lead_valid_i && !stray_i}} & feedline_i;
    end
  end

  // COUNTS
  // The entry that reaches the count sets the bit, and a clear of the same cycle loses to it.
  always_comb begin
    for (int unsigned f = 0; f < Feedlines; f++) begin
      set[f] = stray_q[f] && (count_q[f] == CountLast);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned f = 0; f < Feedlines; f++) begin
        if (restart_i) begin
          count_q[f] <= '0;
        end else if (set[f]) begin
          count_q[f] <= CountSet;
        end else if (clear_i[f] || in_step_q[f]) begin
          count_q[f] <= '0;
        end else if (stray_q[f] && (count_q[f] != CountSet)) begin
          count_q[f] <= count_q[f] + count_t'(1);
        end
      end
    end
  end

  assign set_o = set;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  a_feedline_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lead_valid_i |-> $onehot(feedline_i))
  else $error("zq_tagger_out_of_step: lead entry of no single feedline");

  a_restart_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_i |-> !lead_valid_i && (stray_q == '0) && (in_step_q == '0))
  else $error("zq_tagger_out_of_step: restart with a lead entry in flight");

  // The last cycle's set and clear are held in flops and checked within one cycle, because an
  // implication across cycles inside a generate loop was seen to take another instance's values.
  logic [Feedlines-1:0] set_q;
  logic [Feedlines-1:0] cleared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= '0;
      cleared_q <= '0;
    end else begin
      set_q <= set;
      cleared_q <= clear_i & ~set;
    end
  end

  for (genvar f = 0; f < Feedlines; f++) begin : g_checks
    a_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[f] <= CountSet)
    else $error("zq_tagger_out_of_step: feedline %0d count above %0d", f, ZqOutOfStepLeads);

    a_set_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !set_q[f] || count_q[f] == CountSet)
    else $error("zq_tagger_out_of_step: feedline %0d count not held after its set", f);

    a_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !cleared_q[f] || count_q[f] == '0)
    else $error("zq_tagger_out_of_step: feedline %0d count not cleared", f);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
