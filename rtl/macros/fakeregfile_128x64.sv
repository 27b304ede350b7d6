// Behavioural simulation model of the ASAP7 macro fakeregfile_128x64.
module fakeregfile_128x64 (
    input logic rclk,
    input logic wclk,
    input logic ren_in,
    input logic [6:0] raddr_in,
    output logic [63:0] rdata_out,
    input logic wen_in,
    input logic [6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);

  localparam int unsigned Depth = 128;

  logic [63:0] mem[Depth];

  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if ($isunknown(waddr_in)) begin
        for (int unsigned i = 0; i < Depth; i++) begin
          mem[i] <= 'x;
        end
      end else if (wen_in === 1'b1) begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end else begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | ({64{1'bx}} & wmask_in);
      end
    end
  end

endmodule
