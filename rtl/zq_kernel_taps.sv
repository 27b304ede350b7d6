// Kernel tap store of both banks: taps fetched ahead of each boxcar sum, and the firmware port.
module zq_kernel_taps
  import zq_pkg::*;
#(
    localparam int unsigned Banks = 2
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  zq_word_ctrl_t                                      ctrl_i,
    input  logic            [     Banks-1:0][ZqKernelLenW-1:0] kernel_len_i,
    output logic                                               tap_valid_o,
    output zq_kernel_word_t                                    tap_o,
    input  logic                                               fw_req_i,
    input  logic                                               fw_we_i,
    input  logic                                               fw_bank_i,
    input  logic            [ZqTapAddrW-1:0]                   fw_tap_i,
    input  logic            [   ZqToneW-1:0]                   fw_tone_i,
    input  zq_tap_t                                            fw_wdata_i,
    output logic                                               fw_done_o,
    output zq_tap_t                                            fw_rdata_o
);

  localparam int unsigned Depth = 2 ** ZqTapAddrW;
  localparam int unsigned WordW = $bits(zq_kernel_word_t);
  // The tap reaches tap_o this many cycles after its boxcar's close at ctrl_i, with the sum.
  localparam int unsigned Lead = ZqMixerLatency + ZqIntegratorLatency;
  // ctrl register, address register, RAM read, tap register
  localparam int unsigned ReadDelay = Lead - 4;
  // delay stages that the edge reset needs ahead of the RAM read
  localparam int unsigned MinReadDelay = 2;

  if (Lead < 4 + MinReadDelay) begin : g_bad_lead
    $error(
        "zq_kernel_taps: the boxcar sum follows its control after %0d cycles, at least %0d needed",
        Lead,
        4 + MinReadDelay
    );
  end

  // EDGE RESET
  // The SRAMs keep their taps through reset, so no flop that drives their pins has a clear pin,
  // and a reset in mid-access leaves the pins steady up to the next edge. The later stages of an
  // access take this reset instead. It asserts two or three edges after rst_ni, which must be low
  // for two edges or more, as the reset synchronizer holds it, and releases two edges after it.
  // A request or close taken at the edge where reset asserts may come from logic caught in its
  // clear. The edge reset clears the fourth stage, where a firmware access writes and a tap fetch
  // reads, by the edge that would load it. The first two stages have no reset: their inputs are
  // low in reset, and they take a request in the first cycle after it, while the edge reset still
  // holds.
  logic rst_edge_n;

  zq_reset_edge u_reset_edge (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_edge_n)
  );

  // PREFETCH: CLOSING BOXCAR
  // Lanes, starts and the last flag are the integrator's business.
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl_i.lane_valid, ctrl_i.start, ctrl_i.start_lane, ctrl_i.close_lane,
                         ctrl_i.last};

  logic close_q;
  logic close_bank_q;
  logic [ZqBoxcarsW-1:0] close_boxcar_q;

  always_ff @(posedge clk_i) begin
    close_q <= ctrl_i.close;
    if (ctrl_i.close) begin
      close_bank_q   <= ctrl_i.bank;
      close_boxcar_q <= ctrl_i.boxcar;
    end
  end

  // PREFETCH: TAP ADDRESS
  // Boxcars from K - 1 on all take the last tap.
  logic [ZqKernelLenW-1:0] last_tap;
  logic [  ZqTapAddrW-1:0] fetch_addr;

  assign last_tap = kernel_len_i[close_bank_q] - 1'b1;
  assign fetch_addr = (ZqBoxcarsW'(last_tap) < close_boxcar_q) ? ZqTapAddrW'(last_tap) :
      ZqTapAddrW'(close_boxcar_q);

  logic [ReadDelay:0] rd_valid_q;
  logic rd_bank_q[ReadDelay+1];
  logic [ZqTapAddrW-1:0] rd_addr_q[ReadDelay+1];

  always_ff @(posedge clk_i) begin
    rd_valid_q[0] <= close_q;
    if (close_q) begin
      rd_bank_q[0] <= close_bank_q;
      rd_addr_q[0] <= fetch_addr;
    end
  end

  for (genvar n = 1; n <= ReadDelay; n++) begin : g_delay
    always_ff @(posedge clk_i) begin
      if (!rst_edge_n) begin
        rd_valid_q[n] <= 1'b0;
      end else begin
        rd_valid_q[n] <= rd_valid_q[n-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_valid_q[n-1]) begin
        rd_bank_q[n] <= rd_bank_q[n-1];
        rd_addr_q[n] <= rd_addr_q[n-1];
      end
    end
  end

  logic rd_valid;
  logic rd_bank;
  logic [ZqTapAddrW-1:0] rd_addr;

  assign rd_valid = rd_valid_q[ReadDelay];
  assign rd_bank  = rd_bank_q[ReadDelay];
  assign rd_addr  = rd_addr_q[ReadDelay];

  // FIRMWARE SEQUENCE
  // Take the request, read the word, then write it back with the one tap replaced. Between the
  // two the RAM holds its read data, and no datapath read reaches a bank that firmware may access.
  // The request fields are taken only while no access is under way, so they hold through it.
  logic fw_take, fw_idle;
  logic fw_take_q, fw_read_q, fw_merge_q, fw_write_q;
  logic fw_we_q, fw_bank_q;
  logic [ZqTapAddrW-1:0] fw_tap_q;
  logic [ZqToneW-1:0] fw_tone_q;
  zq_tap_t fw_wdata_q;

  assign fw_idle = !(fw_take_q || fw_read_q || fw_merge_q || fw_write_q);
  assign fw_take = fw_req_i && fw_idle;

  always_ff @(posedge clk_i) begin
    fw_take_q <= fw_take;
    fw_read_q <= fw_take_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_edge_n) begin
      fw_merge_q <= 1'b0;
      fw_write_q <= 1'b0;
    end else begin
      fw_merge_q <= fw_read_q;
      fw_write_q <= fw_merge_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fw_take) begin
      fw_we_q    <= fw_we_i;
      fw_bank_q  <= fw_bank_i;
      fw_tap_q   <= fw_tap_i;
      fw_tone_q  <= fw_tone_i;
      fw_wdata_q <= fw_wdata_i;
    end
  end

  // FIRMWARE DONE
  // The stages of an access cut by reset run on until the edge reset, and rst_ni clears the done
  // that the access is owed, so that it ends with no fw_done_o.
  logic fw_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_owed_q <= 1'b0;
    end else if (fw_take) begin
      fw_owed_q <= 1'b1;
    end else if (fw_write_q) begin
      fw_owed_q <= 1'b0;
    end
  end

  assign fw_done_o = fw_write_q && fw_owed_q;

  // RAM PORTS
  // The datapath wins a collision so that its fixed latency holds; the assertion below catches
  // the collision itself.
  logic [Banks-1:0] dp_hit, fw_hit;
  zq_kernel_word_t ram_rdata[Banks];
  zq_kernel_word_t fw_word;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic req, we;
    logic [ZqTapAddrW-1:0] addr;

    assign dp_hit[b] = rd_valid && (rd_bank == 1'(b));
    assign fw_hit[b] = (fw_read_q || (fw_write_q && fw_we_q)) && (fw_bank_q == 1'(b));
    assign req = dp_hit[b] || fw_hit[b];
    assign we = fw_hit[b] && fw_write_q && !dp_hit[b];
    assign addr = dp_hit[b] ? rd_addr : fw_tap_q;

    zq_ram_1p #(
        .Depth    (Depth),
        .Width    (WordW),
        .SyncReset(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_edge_n),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(fw_word),
        .rdata_o(ram_rdata[b])
    );
  end

  always_comb begin
    fw_word = ram_rdata[fw_bank_q];
    fw_word[fw_tone_q] = fw_wdata_q;
  end

  // FIRMWARE READ DATA
  // An access cut by reset leaves the read data of the last one.
  always_ff @(posedge clk_i) begin
    if (fw_merge_q && !fw_we_q && fw_owed_q) begin
      fw_rdata_o <= ram_rdata[fw_bank_q][fw_tone_q];
    end
  end

  // TAP OUT
  // The fetch stages run on until the edge reset, and a reset of a cycle or two ends before it.
  // A copy of the fetch valids that rst_ni clears drops the fetches that reset cut, so that no
  // tap leaves without its boxcar sum.
  logic [ReadDelay+1:0] fetch_live_q;
  logic tap_bank_q;
  logic tap_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_live_q <= '0;
      tap_read_q   <= 1'b0;
      tap_valid_o  <= 1'b0;
      tap_bank_q   <= 1'b0;
    end else begin
      fetch_live_q <= {fetch_live_q[ReadDelay:0], ctrl_i.close};
      tap_read_q   <= rd_valid && fetch_live_q[ReadDelay+1];
      tap_valid_o  <= tap_read_q;
      if (rd_valid) begin
        tap_bank_q <= rd_bank;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tap_read_q) begin
      tap_o <= ram_rdata[tap_bank_q];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset only disables the checks here.
  /* verilator lint_off SYNCASYNCNET */
  fw_collision_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dp_hit & fw_hit) == '0)
  else $error("firmware access to kernel bank %0d while the datapath reads it", fw_bank_q);

  fw_one_at_a_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fw_req_i |-> fw_idle)
  else $error("kernel firmware request before the previous one is done");

  // A request or close taken out of reset is never stopped by the edge reset's late release.
  fw_done_in_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fw_take |-> ##4 fw_done_o)
  else $error("kernel firmware access not done 4 cycles after its request");

  fetch_in_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_q |-> ##(ReadDelay+1) rd_valid)
  else $error("tap fetch did not reach the RAM %0d cycles after its close", ReadDelay + 1);

  fw_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fw_req_i |-> !$isunknown(
      {fw_we_i, fw_bank_i, fw_tap_i, fw_tone_i}
  ))
  else $error("unknown kernel firmware request");

  ctrl_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      ctrl_i.close
  ) && (ctrl_i.close -> !$isunknown(
      {ctrl_i.bank, ctrl_i.boxcar}
  )))
  else $error("unknown boxcar close at the tap prefetch");

  kernel_len_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_q |-> kernel_len_i[close_bank_q] inside {[1 : Depth]})
  else
    $error("kernel length %0d of bank %0d out of range", kernel_len_i[close_bank_q], close_bank_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
