// Bank of wrapping 32-bit event counters with a registered read port.
module zq_counters #(
    localparam int unsigned Counters = zq_pkg::ZqCounters,
    localparam int unsigned CounterW = zq_pkg::ZqAxilDataW,
    localparam int unsigned SelectW  = $clog2(Counters)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   clear_i,
    input  zq_pkg::zq_counter_inc_t                inc_i,
    input  logic                    [ SelectW-1:0] rd_index_i,
    output logic                    [CounterW-1:0] rd_data_o
);

  logic [Counters-1:0][CounterW-1:0] count_q;
  logic [CounterW-1:0] rd_data_q;
  // Counters as read; entries past Counters are zero so the read mux is 2^n wide.
  logic [CounterW-1:0] rd_words[2**SelectW];

  for (genvar i = 0; i < 2 ** SelectW; i++) begin : g_rd_word
    if (i < Counters) begin : g_word
      assign rd_words[i] = count_q[i];
    end else begin : g_none
      assign rd_words[i] = '0;
    end
  end

  // COUNT
  // A clear drops every increment of its cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Counters; i++) begin
        if (clear_i) begin
          count_q[i] <= '0;
        end else begin
          count_q[i] <= count_q[i] + CounterW'(inc_i[i]);
        end
      end
    end
  end

  // READ
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_q <= '0;
    end else begin
      rd_data_q <= rd_words[rd_index_i];
    end
  end

  assign rd_data_o = rd_data_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [CounterW-1:0] selected;

  assign selected = rd_words[rd_index_i];

  a_read_before_increment :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_data_o == $past(selected))
  else $error("zq_counters: read does not return the value before the increment");

  a_clear_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(clear_i) |-> count_q == '0)
  else $error("zq_counters: counter not zero after a clear");
`endif

endmodule
