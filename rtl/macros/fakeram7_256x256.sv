// Behavioural simulation model of the ASAP7 macro fakeram7_256x256.
module fakeram7_256x256 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned Depth = 256;

  logic [255:0] mem[Depth];

  // WRITE PINS BETWEEN EDGES
  // The macro needs its write pins steady from one rising edge to the next. A change after the
  // time step of an edge, in a cycle in which a write may be enabled, corrupts that write: every
  // word addressed in the cycle becomes unknown at the next edge, and the model flags it.
  realtime edge_time = 0.0;
  bit write_seen = 1'b0;  // write possibly enabled at some point of this cycle
  bit disturbed = 1'b0;
  bit any_word = 1'b0;  // an unknown address while a write was possibly enabled
  bit [Depth-1:0] words_seen = '0;

  function automatic bit write_possible();
    return ce_in !== 1'b0 && we_in !== 1'b0;
  endfunction

  function automatic void note_words();
    if (!write_possible()) return;
    write_seen = 1'b1;
    if ($isunknown(addr_in)) any_word = 1'b1;
    else words_seen[addr_in] = 1'b1;
  endfunction

  always @(ce_in or we_in or addr_in or wd_in) begin
    if ($realtime == edge_time) begin
      // pins of the cycle that starts at this edge
      write_seen = 1'b0;
      any_word   = 1'b0;
      words_seen = '0;
    end else if (write_seen || write_possible()) begin
      disturbed = 1'b1;
    end
    note_words();
  end

  // ACCESS
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
    if (disturbed) begin
      $error("fakeram7_256x256: write pins changed between clock edges");
      for (int unsigned i = 0; i < Depth; i++) begin
        if (any_word || words_seen[i]) mem[i] <= 'x;
      end
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if ($isunknown(addr_in)) begin
        for (int unsigned i = 0; i < Depth; i++) begin
          mem[i] <= 'x;
        end
      end else if (ce_in === 1'b1 && we_in === 1'b1) begin
        mem[addr_in] <= wd_in;
      end else begin
        mem[addr_in] <= 'x;
      end
    end

    // next cycle, from the pins as they stand; a change later in this time step starts it again
    edge_time  = $realtime;
    disturbed  = 1'b0;
    write_seen = 1'b0;
    any_word   = 1'b0;
    words_seen = '0;
    note_words();
  end

endmodule
