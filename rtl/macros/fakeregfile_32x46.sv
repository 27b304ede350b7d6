// Behavioural simulation model of the ASAP7 macro fakeregfile_32x46.
module fakeregfile_32x46 (
    input logic rclk,
    input logic wclk,
    input logic ren_in,
    input logic [4:0] raddr_in,
    output logic [45:0] rdata_out,
    input logic wen_in,
    input logic [4:0] waddr_in,
    input logic [45:0] wdata_in,
    input logic [45:0] wmask_in
);

  localparam int unsigned Depth = 32;

  logic [45:0] mem[Depth];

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
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | ({46{1'bx}} & wmask_in);
      end
    end
  end

endmodule
