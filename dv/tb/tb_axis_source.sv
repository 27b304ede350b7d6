// AXI4-Stream point source with random gaps; logs every accepted point.
module tb_axis_source (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [63:0]          cycle_i,
  output zq_pkg::zq_axis_req_t req_o,
  input  zq_pkg::zq_axis_rsp_t rsp_i
);
  import zq_pkg::*;

  logic [63:0] todo[$];       // points still to send
  logic [63:0] acc_data[$];   // accepted points, oldest first
  logic [63:0] acc_cycle[$];  // their acceptance cycles
  int unsigned gap_percent = 0;
  int unsigned max_gap = 8;
  longint unsigned accepted = 0;
  int unsigned gap_left = 0;
  bit hold = 0;               // keep tvalid low
  int unsigned errors = 0;

  initial req_o = '0;

  function automatic void push(input logic [63:0] point);
    todo.push_back(point);
  endfunction

  function automatic void flush();
    todo.delete();
  endfunction

  function automatic bit busy();
    return todo.size() != 0 || req_o.tvalid;
  endfunction

  function automatic int unsigned next_gap();
    if (gap_percent == 0 || $urandom_range(99, 0) >= gap_percent) return 0;
    return $urandom_range(max_gap, 1);
  endfunction

  task automatic wait_idle();
    while (busy()) @(posedge clk_i);
  endtask

  // DRIVER
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_o.tvalid <= 1'b0;
      gap_left = 0;
    end else begin
      if (req_o.tvalid && rsp_i.tready) begin
        acc_data.push_back(req_o.tdata);
        acc_cycle.push_back(cycle_i);
        accepted++;
      end
      if (!req_o.tvalid || rsp_i.tready) begin
        if (gap_left > 0) begin
          gap_left--;
          req_o.tvalid <= 1'b0;
        end else if (todo.size() != 0 && !hold) begin
          req_o.tvalid <= 1'b1;
          req_o.tdata  <= todo.pop_front();
          req_o.tlast  <= 1'($urandom);
          gap_left = next_gap();
        end else begin
          req_o.tvalid <= 1'b0;
          req_o.tdata  <= {$urandom, $urandom};
          req_o.tlast  <= 1'($urandom);
        end
      end
    end
  end

  // PROTOCOL
  logic reset_held = 1'b0;  // low in the first cycle of the first reset too
  always @(posedge clk_i) reset_held <= !rst_ni;

  a_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.tvalid && !rsp_i.tready |=> req_o.tvalid && $stable(req_o.tdata))
  else begin
    errors++;
    $error("source: tvalid dropped or tdata changed before tready");
  end

  a_ready_in_reset : assert property (@(posedge clk_i) !rst_ni && reset_held |-> !rsp_i.tready)
  else begin
    errors++;
    $error("source: tready high in reset");
  end

  a_ready_known : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(rsp_i.tready))
  else begin
    errors++;
    $error("source: tready unknown");
  end

endmodule
