// AXI4-Lite master with random handshake delays and response checks.
module tb_axil_master (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [63:0]          cycle_i,
  output zq_pkg::zq_axil_req_t req_o,
  input  zq_pkg::zq_axil_rsp_t rsp_i
);
  import zq_pkg::*;

  int unsigned max_delay = 3;  // cycles before each valid and ready
  int unsigned b_delay = 0;  // cycles added before b_ready
  int unsigned writes_open = 0;
  int unsigned reads_open = 0;
  int unsigned errors = 0;
  logic [63:0] accept_cycle;    // later of the AW and W handshakes of the last write
  logic [63:0] response_cycle;  // B handshake of the last write
  logic [63:0] aw_accept_cycle; // AW and W handshakes of the last write
  logic [63:0] w_accept_cycle;
  logic [63:0] read_accept_cycle;  // AR handshake of the last read
  event write_accepted;

  initial req_o = '0;

  function automatic int unsigned pick_delay();
    return (max_delay == 0) ? 0 : $urandom_range(max_delay, 0);
  endfunction

  task automatic idle(input int unsigned cycles);
    /* verilator no_inline_task */
    repeat (cycles) @(posedge clk_i);
  endtask

  // WRITE
  task automatic write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strb = 4'hf);
    /* verilator no_inline_task */
    logic [63:0] aw_cycle;
    logic [63:0] w_cycle;
    fork
      begin
        idle(pick_delay());
        req_o.aw_valid <= 1'b1;
        req_o.aw_addr  <= addr;
        req_o.aw_prot  <= 3'($urandom);
        do @(posedge clk_i); while (!rsp_i.aw_ready);
        aw_cycle = cycle_i;
        req_o.aw_valid <= 1'b0;
        req_o.aw_addr  <= 16'($urandom);
      end
      begin
        idle(pick_delay());
        req_o.w_valid <= 1'b1;
        req_o.w_data  <= data;
        req_o.w_strb  <= strb;
        do @(posedge clk_i); while (!rsp_i.w_ready);
        w_cycle = cycle_i;
        req_o.w_valid <= 1'b0;
        req_o.w_data  <= $urandom;
      end
    join
    accept_cycle = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
    aw_accept_cycle = aw_cycle;
    w_accept_cycle = w_cycle;
    ->write_accepted;
    idle(pick_delay() + b_delay);
    req_o.b_ready <= 1'b1;
    do @(posedge clk_i); while (!rsp_i.b_valid);
    response_cycle = cycle_i;
    resp = rsp_i.b_resp;
    req_o.b_ready <= 1'b0;
  endtask

  // READ
  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    /* verilator no_inline_task */
    idle(pick_delay());
    req_o.ar_valid <= 1'b1;
    req_o.ar_addr  <= addr;
    req_o.ar_prot  <= 3'($urandom);
    do @(posedge clk_i); while (!rsp_i.ar_ready);
    read_accept_cycle = cycle_i;
    req_o.ar_valid <= 1'b0;
    req_o.ar_addr  <= 16'($urandom);
    idle(pick_delay());
    req_o.r_ready <= 1'b1;
    do @(posedge clk_i); while (!rsp_i.r_valid);
    data = rsp_i.r_data;
    resp = rsp_i.r_resp;
    req_o.r_ready <= 1'b0;
  endtask

  // CHECKED ACCESSES
  task automatic write_expect(input logic [15:0] addr, input logic [31:0] data,
                              input logic [1:0] expected);
    /* verilator no_inline_task */
    logic [1:0] resp;
    write(addr, data, resp);
    if (resp !== expected) begin
      errors++;
      $error("axil: write 0x%04h <= 0x%08h answered %0d, expected %0d", addr, data, resp, expected);
    end
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    /* verilator no_inline_task */
    write_expect(addr, data, ZqRespOkay);
  endtask

  task automatic read_expect(input logic [15:0] addr, output logic [31:0] data,
                             input logic [1:0] expected);
    /* verilator no_inline_task */
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp !== expected) begin
      errors++;
      $error("axil: read 0x%04h answered %0d, expected %0d", addr, resp, expected);
    end
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    /* verilator no_inline_task */
    read_expect(addr, data, ZqRespOkay);
  endtask

  // OUTSTANDING TRANSFERS
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_open <= 0;
      reads_open  <= 0;
    end else begin
      writes_open <= writes_open + int'(req_o.aw_valid && rsp_i.aw_ready)
                     - int'(rsp_i.b_valid && req_o.b_ready);
      reads_open <= reads_open + int'(req_o.ar_valid && rsp_i.ar_ready)
                    - int'(rsp_i.r_valid && req_o.r_ready);
    end
  end

  // RESPONSE PROTOCOL
  property p_held(logic valid, logic ready, logic [33:0] payload);
    @(posedge clk_i) disable iff (!rst_ni)
    valid && !ready |=> valid && $stable(payload);
  endproperty

  // Outputs are checked from the second cycle of a reset on, after the
  // asynchronous reset has surely reached them.
  logic reset_held = 1'b0;  // low in the first cycle of the first reset too
  always @(posedge clk_i) reset_held <= !rst_ni;

  a_b_held : assert property (p_held(rsp_i.b_valid, req_o.b_ready, {32'd0, rsp_i.b_resp}))
  else begin
    errors++;
    $error("axil: b_valid dropped or b_resp changed before b_ready");
  end
  a_r_held : assert property (p_held(rsp_i.r_valid, req_o.r_ready, {rsp_i.r_data, rsp_i.r_resp}))
  else begin
    errors++;
    $error("axil: r_valid dropped or r_data changed before r_ready");
  end

  a_quiet_in_reset : assert property (@(posedge clk_i) !rst_ni && reset_held |->
    !(rsp_i.aw_ready || rsp_i.w_ready || rsp_i.ar_ready || rsp_i.b_valid || rsp_i.r_valid))
  else begin
    errors++;
    $error("axil: handshake signal high in reset");
  end

  a_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({rsp_i.aw_ready, rsp_i.w_ready, rsp_i.ar_ready, rsp_i.b_valid, rsp_i.r_valid}))
  else begin
    errors++;
    $error("axil: unknown handshake signal");
  end
  a_r_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_i.r_valid |-> !$isunknown({rsp_i.r_data, rsp_i.r_resp}))
  else begin
    errors++;
    $error("axil: unknown read data");
  end

  a_b_solicited : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_i.b_valid |-> writes_open > 0 || (req_o.aw_valid && rsp_i.aw_ready))
  else begin
    errors++;
    $error("axil: write response without a write");
  end
  a_r_solicited : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_i.r_valid |-> reads_open > 0 || (req_o.ar_valid && rsp_i.ar_ready))
  else begin
    errors++;
    $error("axil: read response without a read");
  end

endmodule
