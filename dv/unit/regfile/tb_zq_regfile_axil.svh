// AXI4-Lite manager of the register file testbenches of both builds, on the including module's
// clk, rst_ni, req and rsp.

  // AXI4-LITE MANAGER
  // Drives at the falling edge, and leaves random payloads on the bus while valid is low. A reset
  // ends every transaction in flight. The handshakes are seen a cycle late, at the falling edge
  // after them.
  logic aw_hs_q = 1'b0;
  logic w_hs_q = 1'b0;
  logic ar_hs_q = 1'b0;
  logic b_hs_q = 1'b0;
  logic r_hs_q = 1'b0;
  logic [1:0] b_resp_q;
  logic [1:0] r_resp_q;
  logic [31:0] r_data_q;

  always @(posedge clk) begin
    aw_hs_q <= rst_ni && req.aw_valid && rsp.aw_ready;
    w_hs_q  <= rst_ni && req.w_valid && rsp.w_ready;
    ar_hs_q <= rst_ni && req.ar_valid && rsp.ar_ready;
    b_hs_q  <= rst_ni && rsp.b_valid && req.b_ready;
    r_hs_q  <= rst_ni && rsp.r_valid && req.r_ready;
    if (rst_ni) begin
      if (rsp.b_valid && req.b_ready) b_resp_q <= rsp.b_resp;
      if (rsp.r_valid && req.r_ready) begin
        r_resp_q <= rsp.r_resp;
        r_data_q <= rsp.r_data;
      end
    end
  end

  int resets = 0;

  task automatic drive_aw(input logic [15:0] addr, input int delay, input int start);
    repeat (delay) @(negedge clk);
    if (start != resets) return;
    req.aw_valid = 1'b1;
    req.aw_addr  = addr;
    req.aw_prot  = 3'($urandom);
    do @(negedge clk); while (!aw_hs_q && start == resets);
    req.aw_valid = 1'b0;
    req.aw_addr  = 16'($urandom);
  endtask

  task automatic drive_w(input logic [31:0] data, input logic [3:0] strb, input int delay,
                         input int start);
    repeat (delay) @(negedge clk);
    if (start != resets) return;
    req.w_valid = 1'b1;
    req.w_data  = data;
    req.w_strb  = strb;
    do @(negedge clk); while (!w_hs_q && start == resets);
    req.w_valid = 1'b0;
    req.w_data  = $urandom;
    req.w_strb  = 4'($urandom);
  endtask

  task automatic drive_ar(input logic [15:0] addr, input int delay, input int start);
    repeat (delay) @(negedge clk);
    if (start != resets) return;
    req.ar_valid = 1'b1;
    req.ar_addr  = addr;
    req.ar_prot  = 3'($urandom);
    do @(negedge clk); while (!ar_hs_q && start == resets);
    req.ar_valid = 1'b0;
    req.ar_addr  = 16'($urandom);
  endtask

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input int max_delay, output logic [1:0] resp);
    int start = resets;
    fork
      drive_aw(addr, $urandom_range(max_delay, 0), start);
      drive_w(data, strb, $urandom_range(max_delay, 0), start);
    join
    do begin
      req.b_ready = max_delay == 0 || $urandom_range(2, 0) != 0;
      @(negedge clk);
    end while (!b_hs_q && start == resets);
    req.b_ready = 1'b0;
    resp = b_resp_q;
  endtask

  task automatic axil_read(input logic [15:0] addr, input int max_delay, output logic [31:0] data,
                           output logic [1:0] resp);
    int start = resets;
    drive_ar(addr, $urandom_range(max_delay, 0), start);
    do begin
      req.r_ready = max_delay == 0 || $urandom_range(2, 0) != 0;
      @(negedge clk);
    end while (!r_hs_q && start == resets);
    req.r_ready = 1'b0;
    data = r_data_q;
    resp = r_resp_q;
  endtask

  function automatic void bus_idle();
    req = '0;
    req.aw_addr = 16'($urandom);
    req.w_data = $urandom;
    req.ar_addr = 16'($urandom);
  endfunction
