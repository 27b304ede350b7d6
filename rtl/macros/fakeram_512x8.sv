// Behavioural simulation model of the ASAP7 macro fakeram_512x8.
module fakeram_512x8 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [8:0] addr_in,
    input logic [7:0] wd_in,
    output logic [7:0] rd_out
);

  localparam int unsigned Depth = 512;

  logic [7:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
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
  end

endmodule
