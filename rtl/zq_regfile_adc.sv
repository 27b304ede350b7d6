// ADC front-end registers and the kernel memory access of the register file.
module zq_regfile_adc
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgAdc
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic              [ZqAxilAddrW-1:0] addr_i,
    input  logic                                write_i,
    input  logic              [ZqAxilDataW-1:0] wdata_i,
    input  logic              [ ZqTimeoutW-1:0] timeout_i,
    input  logic                                active_bank_i,
    output logic                                hit_o,          // address is an ADC register
    output logic                                static_o,
    output logic                                shadow_o,
    output logic                                bad_value_o,    // three cycles after addr_i
    input  logic                                req_i,          // accepted read or committed write
    output logic                                ready_o,
    output logic              [ZqAxilDataW-1:0] rdata_o,
    output zq_adc_cfg_t                         adc_cfg_o,
    output zq_kernel_fw_req_t                   kernel_fw_o,
    input  zq_kernel_fw_rsp_t                   kernel_fw_i,
    input  logic              [ZqFeedlines-1:0] set_i,          // OUT_OF_STEP set by the tagger
    output logic              [ZqFeedlines-1:0] clear_o         // OUT_OF_STEP written with 1
);

  localparam int unsigned AddrW = ZqAxilAddrW;
  localparam int unsigned DataW = ZqAxilDataW;
  localparam int unsigned Feedlines = ZqFeedlines;
  localparam int unsigned Channels = ZqAdcChannels;
  localparam int unsigned FeedlineSelW = $clog2(Feedlines);
  localparam int unsigned ChannelSelW = $clog2(Channels);
  localparam int unsigned WordLsb = 2;
  localparam int unsigned FeedlineLsb = WordLsb + FeedlineSelW;
  localparam int unsigned ChannelLsb = WordLsb + ChannelSelW;
  localparam int unsigned ProductW = ZqDecimW + ZqBoxcarsW;
  localparam int unsigned DecimSplit = 4;
  localparam int unsigned CyclesW = $clog2((ZqWindowMax + 3) / 4 + 1);
  localparam int unsigned Banks = 2;

  // Register fields
  localparam int unsigned BoxcarsLsb = 8;
  localparam int unsigned AlignLsb = 24;
  localparam int unsigned ToneLsb = 8;
  localparam int unsigned SelectFeedlineLsb = 12;
  localparam logic [ZqKernelLenW-1:0] KernelLenMax = ZqKernelLenW'(2 ** ZqTapAddrW);
  localparam logic [ZqKernelLenW-1:0] KernelLenReset = ZqKernelLenW'(1);
  localparam logic [CyclesW-1:0] CyclesReset = CyclesW'((ZqDecimReset * ZqBoxcarsReset + 3) / 4);
  localparam zq_feedline_cfg_t FeedlineReset = '{
      decim: ZqDecimReset,
      boxcars: ZqBoxcarsReset,
      align: '0
  };

  if ((Cfg.build != ZqBuildAdc) || (Cfg.channels != Channels)) begin : g_bad_cfg
    $error("zq_regfile_adc: only the ADC build has these registers");
  end

  typedef enum logic [3:0] {
    SelNone,
    SelFeedline,
    SelKernelLen,
    SelKernelSelect,
    SelKernelData,
    SelOutShift,
    SelFreq,
    SelPhase,
    SelOutOfStep
  } sel_e;

  sel_e sel;
  logic [FeedlineSelW-1:0] feedline;
  logic [ChannelSelW-1:0] channel;
  zq_feedline_cfg_t new_feedline;
  logic [ZqKernelLenW-1:0] new_kernel_len;
  logic [ZqOutShiftW-1:0] new_out_shift;
  logic shadow_bank;

  // Registers
  zq_feedline_cfg_t [Feedlines-1:0] feedline_q;
  logic [Channels-1:0][ZqPhaseW-1:0] freq_q;
  logic [Channels-1:0][ZqPhaseW-1:0] phase_q;
  logic [Banks-1:0][Feedlines-1:0][ZqKernelLenW-1:0] kernel_len_q;
  logic [Banks-1:0][Channels-1:0][ZqOutShiftW-1:0] out_shift_q;
  logic [ZqTapAddrW-1:0] select_tap_q;
  logic [ZqToneW-1:0] select_tone_q;
  logic [FeedlineSelW-1:0] select_feedline_q;
  logic [Feedlines-1:0] clear_q;
  logic [Feedlines-1:0] out_of_step_q;

  // Range checks
  logic [ProductW-1:0] partial_low_q;  // B * D[3:0]
  logic [ProductW-1:0] partial_high_q;  // B * D[6:4]
  logic [ProductW-1:0] product_q;
  logic [ProductW-1:0] window_cycles;
  logic feedline_bad;
  logic bad_q;
  logic [Feedlines-1:0][CyclesW-1:0] cycles_q;  // ceil(B * D / 4) of each feedline
  logic [1:0][CyclesW-1:0] pair_max_q;
  logic [ZqTimeoutW-1:0] timeout_floor_q;

  // Access
  logic write_req;
  logic fw_req_q;
  logic fw_we_q;
  zq_tap_t fw_wdata_q;
  logic pending_q;
  logic [DataW-1:0] rdata_q;
  logic [DataW-1:0] plain_rdata;

  // DECODE
  assign feedline = addr_i[WordLsb+:FeedlineSelW];
  assign channel  = addr_i[WordLsb+:ChannelSelW];

  always_comb begin
    sel = SelNone;
    if (addr_i[WordLsb-1:0] == '0) begin
      if (addr_i[AddrW-1:FeedlineLsb] == ZqRegFeedlineBase[AddrW-1:FeedlineLsb]) begin
        sel = SelFeedline;
      end else if (addr_i[AddrW-1:FeedlineLsb] == ZqRegKernelLenBase[AddrW-1:FeedlineLsb]) begin
        sel = SelKernelLen;
      end else if (addr_i[AddrW-1:ChannelLsb] == ZqRegOutShiftBase[AddrW-1:ChannelLsb]) begin
        sel = SelOutShift;
      end else if (addr_i[AddrW-1:ChannelLsb] == ZqRegFreqBase[AddrW-1:ChannelLsb]) begin
        sel = SelFreq;
      end else if (addr_i[AddrW-1:ChannelLsb] == ZqRegPhaseBase[AddrW-1:ChannelLsb]) begin
        sel = SelPhase;
      end else if (addr_i == ZqRegKernelSelect) begin
        sel = SelKernelSelect;
      end else if (addr_i == ZqRegKernelData) begin
        sel = SelKernelData;
      end else if (addr_i == ZqRegOutOfStep) begin
        sel = SelOutOfStep;
      end
    end
  end

  assign hit_o = sel != SelNone;
  assign static_o = sel inside {SelFeedline, SelFreq, SelPhase};
  assign shadow_o = sel inside {SelKernelLen, SelKernelData, SelOutShift};

  assign new_feedline.decim = wdata_i[ZqDecimW-1:0];
  assign new_feedline.boxcars = wdata_i[BoxcarsLsb+:ZqBoxcarsW];
  assign new_feedline.align = wdata_i[AlignLsb+:ZqAlignW];
  assign new_kernel_len = wdata_i[ZqKernelLenW-1:0];
  assign new_out_shift = wdata_i[ZqOutShiftW-1:0];

  // Firmware reaches only the shadow bank.
  assign shadow_bank = !active_bank_i;

  // RANGE CHECKS
  // B * D takes two stages, partial products and their sum, and the verdict a third, so the
  // checks are ready three cycles after the address and data. They hold until the next
  // transaction.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_low_q  <= '0;
      partial_high_q <= '0;
      product_q      <= '0;
    end else begin
      partial_low_q <= ProductW'(new_feedline.boxcars) *
          ProductW'(new_feedline.decim[DecimSplit-1:0]);
      partial_high_q <= ProductW'(new_feedline.boxcars) *
          ProductW'(new_feedline.decim[ZqDecimW-1:DecimSplit]);
      product_q <= partial_low_q + (partial_high_q << DecimSplit);
    end
  end

  assign window_cycles = (product_q + ProductW'(3)) >> 2;

  assign feedline_bad = (new_feedline.decim < ZqDecimW'(ZqDecimMin)) ||
      (new_feedline.decim > ZqDecimW'(ZqDecimMax)) || (new_feedline.boxcars == '0) ||
      (product_q < ProductW'(ZqWindowMin)) || (product_q > ProductW'(ZqWindowMax)) ||
      (ZqTimeoutW'(window_cycles) + ZqTimeoutW'(ZqAdcTimeoutMargin) > timeout_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_q <= 1'b0;
    end else begin
      bad_q <= 1'b0;
      if (write_i) begin
        unique case (sel)
          SelFeedline:  bad_q <= feedline_bad;
          SelKernelLen: bad_q <= (new_kernel_len == '0) || (new_kernel_len > KernelLenMax);
          SelOutShift:  bad_q <= new_out_shift > ZqOutShiftW'(ZqOutShiftMax);
          default: begin
            if (addr_i == ZqRegTimeout) begin
              bad_q <= wdata_i[ZqTimeoutW-1:0] < timeout_floor_q;
            end
          end
        endcase
      end
    end
  end

  assign bad_value_o = bad_q;

  // Floor of TIMEOUT from the longest window, two cycles behind a FEEDLINE write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_max_q      <= {2{CyclesReset}};
      timeout_floor_q <= ZqTimeoutW'(CyclesReset) + ZqTimeoutW'(ZqAdcTimeoutMargin);
    end else begin
      pair_max_q[0] <= (cycles_q[0] > cycles_q[1]) ? cycles_q[0] : cycles_q[1];
      pair_max_q[1] <= (cycles_q[2] > cycles_q[3]) ? cycles_q[2] : cycles_q[3];
      timeout_floor_q <= ZqTimeoutW'((pair_max_q[0] > pair_max_q[1]) ? pair_max_q[0] :
          pair_max_q[1]) + ZqTimeoutW'(ZqAdcTimeoutMargin);
    end
  end

  // WRITES
  assign write_req = req_i && write_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feedline_q        <= {Feedlines{FeedlineReset}};
      cycles_q          <= {Feedlines{CyclesReset}};
      freq_q            <= '0;
      phase_q           <= '0;
      kernel_len_q      <= {(Banks * Feedlines) {KernelLenReset}};
      out_shift_q       <= '0;
      select_tap_q      <= '0;
      select_tone_q     <= '0;
      select_feedline_q <= '0;
    end else if (write_req) begin
      unique case (sel)
        SelFeedline: begin
          feedline_q[feedline] <= new_feedline;
          cycles_q[feedline]   <= window_cycles[CyclesW-1:0];
        end
        SelKernelLen: kernel_len_q[shadow_bank][feedline] <= new_kernel_len;
        SelKernelSelect: begin
          select_tap_q      <= wdata_i[ZqTapAddrW-1:0];
          select_tone_q     <= wdata_i[ToneLsb+:ZqToneW];
          select_feedline_q <= wdata_i[SelectFeedlineLsb+:FeedlineSelW];
        end
        SelOutShift:  out_shift_q[shadow_bank][channel] <= new_out_shift;
        SelFreq:      freq_q[channel] <= wdata_i;
        SelPhase:     phase_q[channel] <= wdata_i;
        default:      ;
      endcase
    end
  end

  // OUT OF STEP
  // Write 1 to clear, never refused for the state of the block. The tagger clears its counts with
  // the same pulse, and its set wins over it here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q       <= '0;
      out_of_step_q <= '0;
    end else begin
      clear_q       <= (write_req && (sel == SelOutOfStep)) ? wdata_i[Feedlines-1:0] : '0;
      out_of_step_q <= set_i | (out_of_step_q & ~clear_q);
    end
  end

  assign clear_o = clear_q;

  always_comb begin
    adc_cfg_o            = '0;
    adc_cfg_o.feedline   = feedline_q;
    adc_cfg_o.freq       = freq_q;
    adc_cfg_o.phase      = phase_q;
    adc_cfg_o.kernel_len = kernel_len_q;
    adc_cfg_o.out_shift  = out_shift_q;
  end

  // KERNEL MEMORY ACCESS
  // One request per KERNEL_DATA access, answered by a done pulse. The feedline does the
  // read-modify-write of the tap word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_req_q   <= 1'b0;
      fw_we_q    <= 1'b0;
      fw_wdata_q <= '0;
      pending_q  <= 1'b0;
    end else begin
      fw_req_q <= req_i && (sel == SelKernelData);
      if (req_i && (sel == SelKernelData)) begin
        fw_we_q    <= write_i;
        fw_wdata_q <= zq_tap_t'(wdata_i);
        pending_q  <= 1'b1;
      end else if (kernel_fw_i.done) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    kernel_fw_o          = '0;
    kernel_fw_o.req      = fw_req_q;
    kernel_fw_o.we       = fw_we_q;
    kernel_fw_o.feedline = select_feedline_q;
    kernel_fw_o.tap      = select_tap_q;
    kernel_fw_o.tone     = select_tone_q;
    kernel_fw_o.wdata    = fw_wdata_q;
  end

  // READ DATA
  always_comb begin
    plain_rdata = '0;
    unique case (sel)
      SelFeedline: begin
        plain_rdata[ZqDecimW-1:0] = feedline_q[feedline].decim;
        plain_rdata[BoxcarsLsb+:ZqBoxcarsW] = feedline_q[feedline].boxcars;
        plain_rdata[AlignLsb+:ZqAlignW] = feedline_q[feedline].align;
      end
      SelKernelLen: plain_rdata[ZqKernelLenW-1:0] = kernel_len_q[shadow_bank][feedline];
      SelKernelSelect: begin
        plain_rdata[ZqTapAddrW-1:0] = select_tap_q;
        plain_rdata[ToneLsb+:ZqToneW] = select_tone_q;
        plain_rdata[SelectFeedlineLsb+:FeedlineSelW] = select_feedline_q;
      end
      SelOutShift: plain_rdata[ZqOutShiftW-1:0] = out_shift_q[shadow_bank][channel];
      SelFreq: plain_rdata = freq_q[channel];
      SelPhase: plain_rdata = phase_q[channel];
      SelOutOfStep: plain_rdata[Feedlines-1:0] = out_of_step_q;
      default: plain_rdata = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (req_i && !write_i) begin
      rdata_q <= plain_rdata;
    end else if (kernel_fw_i.done && pending_q && !fw_we_q) begin
      rdata_q <= DataW'(kernel_fw_i.rdata);
    end
  end

  assign ready_o = !pending_q;
  assign rdata_o = rdata_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kernel_fw_o.req |=> !kernel_fw_o.req)
  else $error("zq_regfile_adc: kernel request longer than one cycle");

  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !pending_q)
  else $error("zq_regfile_adc: access while a kernel access is outstanding");

  a_done_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kernel_fw_i.done |-> pending_q)
  else $error("zq_regfile_adc: kernel done with no request outstanding");

  a_done_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kernel_fw_o.req |-> ##[0:4] kernel_fw_i.done)
  else $error("zq_regfile_adc: kernel access not done within 4 cycles");

  a_clear_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_q != '0 |=> clear_q == '0)
  else $error("zq_regfile_adc: OUT_OF_STEP clear longer than one cycle");

  // OUT_OF_STEP bits set and cleared in the last cycle
  logic [Feedlines-1:0] set_seen_q;
  logic [Feedlines-1:0] cleared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_seen_q <= '0;
      cleared_q  <= '0;
    end else begin
      set_seen_q <= set_i;
      cleared_q  <= clear_q & ~set_i;
    end
  end

  a_set_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_of_step_q & set_seen_q) == set_seen_q)
  else $error("zq_regfile_adc: OUT_OF_STEP set lost");

  a_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_of_step_q & cleared_q) == '0)
  else $error("zq_regfile_adc: OUT_OF_STEP bit written with 1 and not set stays set");

  a_window_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_req && (sel == SelFeedline) |->
      (product_q >= ProductW'(ZqWindowMin)) && (product_q <= ProductW'(ZqWindowMax)))
  else $error("zq_regfile_adc: FEEDLINE written with a window outside its range");
`endif

endmodule
