// Two-entry skid buffer with registered valid and data towards the sink.
module zq_axis_skid #(
    parameter type T = logic [7:0],
    localparam int unsigned CntW = 2
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            in_valid_i,
    output logic            in_ready_o,
    input  T                in_data_i,
    output logic            out_valid_o,
    input  logic            out_ready_i,
    output T                out_data_o,
    output logic [CntW-1:0] count_o
);

  logic out_valid_q;
  logic skid_valid_q;
  T out_data_q;
  T skid_data_q;
  logic out_load;

  // The sink's ready only loads the output register and the two valid flags. The source sees
  // the skid flag alone, so its side never waits on out_ready_i.
  assign in_ready_o = ~skid_valid_q;
  assign out_load   = ~out_valid_q | out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= skid_valid_q | in_valid_i | ~out_load;
      skid_valid_q <= (skid_valid_q | in_valid_i) & ~out_load;
    end
  end

  // DATA
  // The skid register follows the input while it is free, so it holds the beat that arrived
  // in the cycle the output stalled.
  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (!skid_valid_q) begin
      skid_data_q <= in_data_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;
  assign count_o = CntW'(out_valid_q) + CntW'(skid_valid_q);

`ifndef SYNTHESIS
  // ASSERTIONS
  /* verilator lint_off SYNCASYNCNET */
  /* verilator coverage_off */
  localparam int unsigned RefW = 2;

  // Reference queue of the beats taken and not yet sent, in order
  T ref_data_q[2**RefW];
  logic [RefW-1:0] ref_head_q;
  logic [RefW-1:0] ref_tail_q;
  logic [RefW:0] ref_count_q;
  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_head_q  <= '0;
      ref_tail_q  <= '0;
      ref_count_q <= '0;
    end else begin
      ref_head_q  <= ref_head_q + RefW'(pop);
      ref_tail_q  <= ref_tail_q + RefW'(push);
      ref_count_q <= ref_count_q + (RefW + 1)'(push) - (RefW + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      ref_data_q[ref_tail_q] <= in_data_i;
    end
  end

  a_skid_needs_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> out_valid_q)
  else $error("zq_axis_skid: skid entry without an output entry");

  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("zq_axis_skid: output changed before it was taken");

  a_beats_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (RefW + 1)'(count_o) == ref_count_q)
  else $error("zq_axis_skid: %0d entries held, %0d beats taken and not sent", count_o, ref_count_q);

  a_beat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> out_data_o == ref_data_q[ref_head_q])
  else $error("zq_axis_skid: output beat is not the oldest beat taken");
  /* verilator coverage_on */
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
