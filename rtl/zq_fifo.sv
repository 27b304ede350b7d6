// Synchronous FIFO with a type-parameterised payload and first-word fall-through.
module zq_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned CntW = $clog2(Depth + 1)
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            clear_i,
    input  logic            in_valid_i,
    output logic            in_ready_o,
    input  T                in_data_i,
    output logic            out_valid_o,
    input  logic            out_ready_i,
    output T                out_data_o,
    output logic [CntW-1:0] count_o
);

  localparam int unsigned FlopMaxBits = zq_macro_pkg::ZqFlopMaxBits;
  localparam int unsigned DataW = $bits(T);
  localparam bit UseRam = ((Depth * DataW) > FlopMaxBits) && (Depth >= 4);
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  if (Depth < 1) begin : g_bad_depth
    $error("zq_fifo: Depth must be at least 1");
  end

  logic push;
  logic pop;
  logic full_q;
  logic empty_q;
  logic [CntW-1:0] count_q;
  logic [CntW-1:0] count_d;
  logic full_d;
  logic empty_d;

  assign in_ready_o = ~full_q;
  assign out_valid_o = ~empty_q;
  assign push = in_valid_i & ~full_q;
  assign pop = out_ready_i & ~empty_q;
  assign count_o = count_q;

  // Next count and flags: the sums and compares use registers only; the handshakes select.
  always_comb begin
    count_d = count_q;
    full_d  = full_q;
    empty_d = empty_q;
    if (clear_i) begin
      count_d = '0;
      full_d  = 1'b0;
      empty_d = 1'b1;
    end else if (push && !pop) begin
      count_d = count_q + CntW'(1);
      full_d  = (count_q == CntW'(Depth - 1));
      empty_d = 1'b0;
    end else if (pop && !push) begin
      count_d = count_q - CntW'(1);
      full_d  = 1'b0;
      empty_d = (count_q == CntW'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      full_q  <= 1'b0;
      empty_q <= 1'b1;
    end else begin
      count_q <= count_d;
      full_q  <= full_d;
      empty_q <= empty_d;
    end
  end

  if (!UseRam) begin : g_flop

    T mem_q[Depth];
    logic [PtrW-1:0] wptr_q;
    logic [PtrW-1:0] rptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wptr_q <= '0;
        rptr_q <= '0;
      end else if (clear_i) begin
        wptr_q <= '0;
        rptr_q <= '0;
      end else begin
        if (push) begin
          wptr_q <= (wptr_q == LastPtr) ? '0 : wptr_q + PtrW'(1);
        end
        if (pop) begin
          rptr_q <= (rptr_q == LastPtr) ? '0 : rptr_q + PtrW'(1);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wptr_q] <= in_data_i;
      end
    end

    // Entries as read; entries past Depth are zero so the read mux is 2^n wide.
    T rd_words[2**PtrW];

    for (genvar i = 0; i < 2 ** PtrW; i++) begin : g_rd_word
      if (i < Depth) begin : g_word
        assign rd_words[i] = mem_q[i];
      end else begin : g_none
        assign rd_words[i] = T'('0);
      end
    end

    assign out_data_o = rd_words[rptr_q];

  end else begin : g_ram

    // Entries sit in exactly one place, oldest first: the output buffer (buf_cnt_q entries,
    // buf_q[0] oldest), the RAM read in flight (rd_pend_q), the RAM (from rptr_q to wptr_q; the
    // wrap flags tell a full RAM from an empty one).
    // A push goes to the RAM only while the buffer and the read in flight hold two entries
    // (or the RAM already holds some), so the RAM never needs more than Depth-2 words and
    // the buffer is never empty while the FIFO is not: out_valid_o = !empty is exact.
    localparam int unsigned RamDepth = Depth - 2;
    localparam int unsigned RamPtrW = $clog2(RamDepth);
    localparam logic [RamPtrW-1:0] RamLastPtr = RamPtrW'(RamDepth - 1);

    logic [RamPtrW-1:0] wptr_q;
    logic [RamPtrW-1:0] rptr_q;
    logic wwrap_q;
    logic rwrap_q;
    logic rd_pend_q;
    logic [1:0] buf_cnt_q;
    T buf_q[2];

    logic buf_two;
    logic ram_empty;
    logic room;
    logic bypass;
    logic ram_we;
    logic ram_re;
    T ram_rdata;
    T first_data;

    assign ram_empty = (wptr_q == rptr_q) && (wwrap_q == rwrap_q);
    // The buffer and the read in flight hold at most two entries; they hold two exactly when
    // buf_two. A pop always leaves room for one more.
    assign buf_two = buf_cnt_q[1] | (buf_cnt_q[0] & rd_pend_q);
    assign room = pop | ~buf_two;
    assign bypass = push & ram_empty & room;
    assign ram_we = push & ~bypass;
    assign ram_re = ~ram_empty & room;

    zq_ram_1r1w #(
        .Depth(RamDepth),
        .Width(DataW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (ram_we),
        .waddr_i(wptr_q),
        .wdata_i(in_data_i),
        .wmask_i({DataW{1'b1}}),
        .re_i   (ram_re),
        .raddr_i(rptr_q),
        .rdata_o(ram_rdata)
    );

    // Buffer: entries that arrive this cycle are the landing read, then the bypassed push; only
    // the first of them can be a RAM word. Slots past the count hold don't-care data, so the
    // slots load without checking that an entry arrives:
    //   slot 0 loads when it is free or popped: slot 1 if that held an entry, else the first;
    //   slot 1 loads the first arrival when slot 0 stays and slot 1 is free, else in_data_i
    //   (the second arrival, or the first when the buffer held two and pops, as no read is in
    //   flight then). It keeps its entry only when the buffer holds two and does not pop.
    assign first_data = rd_pend_q ? ram_rdata : in_data_i;

    always_ff @(posedge clk_i) begin
      if (buf_cnt_q == 2'd0 || pop) begin
        buf_q[0] <= buf_cnt_q[1] ? buf_q[1] : first_data;
      end
      if (!buf_cnt_q[1] || pop) begin
        buf_q[1] <= (buf_cnt_q[0] && !pop) ? first_data : in_data_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wptr_q <= '0;
        rptr_q <= '0;
        wwrap_q <= 1'b0;
        rwrap_q <= 1'b0;
        rd_pend_q <= 1'b0;
        buf_cnt_q <= '0;
      end else if (clear_i) begin
        wptr_q <= '0;
        rptr_q <= '0;
        wwrap_q <= 1'b0;
        rwrap_q <= 1'b0;
        rd_pend_q <= 1'b0;
        buf_cnt_q <= '0;
      end else begin
        if (ram_we) begin
          wptr_q  <= (wptr_q == RamLastPtr) ? '0 : wptr_q + RamPtrW'(1);
          wwrap_q <= wwrap_q ^ (wptr_q == RamLastPtr);
        end
        if (ram_re) begin
          rptr_q  <= (rptr_q == RamLastPtr) ? '0 : rptr_q + RamPtrW'(1);
          rwrap_q <= rwrap_q ^ (rptr_q == RamLastPtr);
        end
        rd_pend_q <= ram_re;
        buf_cnt_q <= buf_cnt_q + {1'b0, rd_pend_q} + {1'b0, bypass} - {1'b0, pop};
      end
    end

    assign out_data_o = buf_q[0];

  end

`ifndef SYNTHESIS
  // Concurrent checks. disable iff reads rst_ni outside the asynchronous reset, by intent; the
  // count bound is constant-true for Depth = 1 (count_o is one bit wide), by intent.
  /* verilator lint_off SYNCASYNCNET */
  /* verilator lint_off CMPCONST */
  /* verilator coverage_off */
  property p_count_bound;
    @(posedge clk_i) disable iff (!rst_ni) count_q <= CntW'(Depth);
  endproperty
  a_count_bound :
  assert property (p_count_bound)
  else $error("zq_fifo: count %0d exceeds Depth %0d", count_q, Depth);

  a_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (full_q == (count_q == CntW'(Depth))) && (empty_q == (count_q == '0)))
  else $error("zq_fifo: full/empty flags disagree with count");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q < CntW'(Depth) || pop)
  else $error("zq_fifo: overflow");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0)
  else $error("zq_fifo: underflow");

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !clear_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("zq_fifo: out_data_o changed while out_valid_o && !out_ready_i");

  if (UseRam) begin : g_ram_checks
    // Words held in the RAM, from the pointers and wrap flags.
    logic [CntW-1:0] ram_used;
    assign ram_used = (g_ram.wwrap_q == g_ram.rwrap_q) ?
        CntW'(g_ram.wptr_q) - CntW'(g_ram.rptr_q) :
        CntW'(Depth - 2) - CntW'(g_ram.rptr_q) + CntW'(g_ram.wptr_q);
    a_ram_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (g_ram.buf_cnt_q <= 2'd2) &&
        (CntW'(g_ram.buf_cnt_q) + CntW'(g_ram.rd_pend_q) + ram_used == count_q))
    else $error("zq_fifo: buffer, read pipe and RAM counts do not add up to count");

    a_out_valid_buf :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (g_ram.buf_cnt_q != '0))
    else $error("zq_fifo: out_valid_o without an entry in the output buffer");

    a_ram_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ram_used <= CntW'(Depth - 2))
    else $error("zq_fifo: RAM holds more than Depth-2 entries");
  end
  /* verilator coverage_on */
  /* verilator lint_on CMPCONST */
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
