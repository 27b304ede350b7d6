// Detector frame sink with selectable tready patterns, used by the testbenches of both builds.
module tb_axis_sink (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  zq_pkg::zq_axis_req_t req_i,
  output zq_pkg::zq_axis_rsp_t rsp_o
);
  import tb_sink_pkg::*;

  sink_mode_e mode = SinkAlways;
  int unsigned ready_percent = 50;  // random mode
  int unsigned max_on = 16;         // burst mode, run lengths
  int unsigned max_off = 64;
  int unsigned stall_cycles = 2000; // stall mode, low this long then high as long
  longint unsigned beats = 0;
  int unsigned errors = 0;
  int unsigned run_left = 0;
  bit run_high = 1;

  initial rsp_o = '0;

  function automatic void set_mode(input sink_mode_e new_mode);
    mode = new_mode;
    run_left = 0;
  endfunction

  function automatic bit next_ready();
    case (mode)
      SinkAlways: return 1'b1;
      SinkNever: return 1'b0;
      SinkRandom: return $urandom_range(99, 0) < ready_percent;
      default: begin
        if (run_left == 0) begin
          run_high = !run_high;
          if (mode == SinkStall) run_left = stall_cycles;
          else run_left = run_high ? $urandom_range(max_on, 1) : $urandom_range(max_off, 1);
        end
        run_left--;
        return run_high;
      end
    endcase
  endfunction

  // The sink keeps its pattern through reset, so the first cycle after a
  // reset release can already offer tready.
  always @(posedge clk_i) begin
    if (rst_ni && req_i.tvalid && rsp_o.tready) begin
      beats++;
    end
    rsp_o.tready <= next_ready();
  end

  // PROTOCOL
  logic reset_held = 1'b0;  // low in the first cycle of the first reset too
  always @(posedge clk_i) reset_held <= !rst_ni;

  a_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.tvalid && !rsp_o.tready |=> req_i.tvalid && $stable(req_i.tdata) && $stable(req_i.tlast))
  else begin
    errors++;
    $error("sink: tvalid dropped or tdata changed before tready");
  end

  a_valid_in_reset : assert property (@(posedge clk_i) !rst_ni && reset_held |-> !req_i.tvalid)
  else begin
    errors++;
    $error("sink: tvalid high in reset");
  end

  a_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(req_i.tvalid) && (!req_i.tvalid || !$isunknown({req_i.tdata, req_i.tlast})))
  else begin
    errors++;
    $error("sink: unknown tvalid or beat");
  end

endmodule
