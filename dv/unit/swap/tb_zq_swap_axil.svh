  // REGISTER ACCESS
  localparam logic [31:0] LlrScaleOne = 32'd256;
  localparam logic [10:0] TwoStates = 11'b000_0100_0;  // bit values 0 and 1, no leak

  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    @(negedge clk_i);
    axil_req.aw_valid = 1'b1;
    axil_req.aw_addr  = addr;
    axil_req.w_valid  = 1'b1;
    axil_req.w_data   = data;
    axil_req.w_strb   = 4'hf;
    axil_req.b_ready  = 1'b1;
    while (axil_req.aw_valid || axil_req.w_valid) begin
      @(posedge clk_i);
      if (axil_rsp.aw_ready) axil_req.aw_valid <= 1'b0;
      if (axil_rsp.w_ready) axil_req.w_valid <= 1'b0;
      @(negedge clk_i);
    end
    while (!axil_rsp.b_valid) @(negedge clk_i);
    if (axil_rsp.b_resp != 2'b00) fail($sformatf("write of 0x%h to 0x%h refused", data, addr));
    @(posedge clk_i);
    @(negedge clk_i);
    axil_req.b_ready = 1'b0;
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    @(negedge clk_i);
    axil_req.ar_valid = 1'b1;
    axil_req.ar_addr  = addr;
    axil_req.r_ready  = 1'b1;
    do @(posedge clk_i); while (!axil_rsp.ar_ready);
    @(negedge clk_i);
    axil_req.ar_valid = 1'b0;
    while (!axil_rsp.r_valid) @(negedge clk_i);
    data = axil_rsp.r_data;
    @(posedge clk_i);
    @(negedge clk_i);
    axil_req.r_ready = 1'b0;
  endtask

  // PARAMETERS
  // One state of channel 0 in the shadow bank: mean (mu_i, 0), L = 0.25 I, k = 0.
  task automatic write_state(int state, int mu_i);
    logic [31:0] field_a, field_b;
    field_a = (state == 0) ? 32'(TwoStates) : '0;
    field_b = (state == 0) ? LlrScaleOne : '0;
    reg_write(ZqRegParamBase + 16'(16 * state), {16'd0, 16'(mu_i)});
    reg_write(ZqRegParamBase + 16'(16 * state + 4), {16'd0, 16'd16384});
    reg_write(ZqRegParamBase + 16'(16 * state + 8), {field_a[10:0], 5'd0, 16'd16384});
    reg_write(ZqRegParamBase + 16'(16 * state + 12), {field_b[11:0], 20'd0});
  endtask

  // State 0 at +mu and state 1 at -mu, so a point at +mu gives a positive LLR.
  task automatic write_shadow(int mu);
    write_state(0, mu);
    write_state(1, -mu);
    write_state(2, 0);
  endtask

  // Reads STATUS until the swap shows complete, and fails when a read issued after `cycles`
  // cycles still shows it pending.
  int unsigned tb_cycles = 0;

  always @(posedge clk_i) tb_cycles++;

  task automatic wait_not_pending(int unsigned cycles, string name);
    logic [31:0] status;
    int unsigned start;
    start = tb_cycles;
    forever begin
      reg_read(ZqRegStatus, status);
      if (!status[2]) return;
      if (tb_cycles - start > cycles) break;
    end
    fail($sformatf("%s: swap still pending %0d cycles after the request", name, cycles));
  endtask
