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
  localparam int unsigned MinLead = 4;
  localparam int unsigned ReadDelay = Lead - MinLead;

  if (Lead < MinLead) begin : g_bad_lead
    $error(
        "zq_kernel_taps: the boxcar sum follows its control after %0d cycles, at least %0d needed",
        Lead,
        MinLead
    );
  end

  // PREFETCH: CLOSING BOXCAR
  // Lanes, starts and the last flag are the integrator's business.
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl_i.lane_valid, ctrl_i.start, ctrl_i.start_lane, ctrl_i.close_lane,
                         ctrl_i.last};

  logic close_q;
  logic close_bank_q;
  logic [ZqBoxcarsW-1:0] close_boxcar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= 1'b0;
    end else begin
      close_q <= ctrl_i.close;
    end
  end

  always_ff @(posedge clk_i) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q[0] <= 1'b0;
    end else begin
      rd_valid_q[0] <= close_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_q) begin
      rd_bank_q[0] <= close_bank_q;
      rd_addr_q[0] <= fetch_addr;
    end
  end

  for (genvar n = 1; n <= ReadDelay; n++) begin : g_delay
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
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
  // Read the word, then write it back with the one tap replaced. Between the two the RAM holds
  // its read data, and no datapath read reaches a bank that firmware may access.
  logic fw_read_q, fw_merge_q, fw_write_q;
  logic fw_we_q, fw_bank_q;
  logic [ZqTapAddrW-1:0] fw_tap_q;
  logic [ZqToneW-1:0] fw_tone_q;
  zq_tap_t fw_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_read_q  <= 1'b0;
      fw_merge_q <= 1'b0;
      fw_write_q <= 1'b0;
    end else begin
      fw_read_q  <= fw_req_i;
      fw_merge_q <= fw_read_q;
      fw_write_q <= fw_merge_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fw_req_i) begin
      fw_we_q    <= fw_we_i;
      fw_bank_q  <= fw_bank_i;
      fw_tap_q   <= fw_tap_i;
      fw_tone_q  <= fw_tone_i;
      fw_wdata_q <= fw_wdata_i;
    end
  end

  assign fw_done_o = fw_write_q;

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
        .Depth(Depth),
        .Width(WordW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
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
  always_ff @(posedge clk_i) begin
    if (fw_merge_q && !fw_we_q) begin
      fw_rdata_o <= ram_rdata[fw_bank_q][fw_tone_q];
    end
  end

  // TAP OUT
  logic tap_bank_q;
  logic tap_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_read_q  <= 1'b0;
      tap_valid_o <= 1'b0;
      tap_bank_q  <= 1'b0;
    end else begin
      tap_read_q  <= rd_valid;
      tap_valid_o <= tap_read_q;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fw_req_i |-> !(fw_read_q || fw_merge_q || fw_write_q))
  else $error("kernel firmware request before the previous one is done");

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
