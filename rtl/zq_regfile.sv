// AXI4-Lite register file: channel map, counters, parameter window, statistics and ADC settings.
module zq_regfile #(
    parameter zq_pkg::zq_cfg_t Cfg = zq_pkg::ZqCfgIq,
    parameter type axil_req_t = zq_pkg::zq_axil_req_t,
    parameter type axil_rsp_t = zq_pkg::zq_axil_rsp_t,
    localparam int unsigned ChannelW = zq_pkg::ZqChannelW,
    localparam int unsigned StateW = 2,
    localparam int unsigned ParamW = zq_pkg::ZqParamW,
    localparam int unsigned CountW = zq_pkg::ZqCountW,
    localparam int unsigned TimeoutW = zq_pkg::ZqTimeoutW,
    localparam int unsigned DepthW = zq_pkg::ZqDepthW,
    localparam int unsigned Feedlines = zq_pkg::ZqFeedlines
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // The protection fields are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  axil_req_t                                    axil_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output axil_rsp_t                                    axil_rsp_o,
    input  logic                                         drained_i,
    input  logic                                         swap_pending_i,
    input  logic                                         active_bank_i,
    input  zq_pkg::zq_round_t                            r_swap_i,
    input  zq_pkg::zq_round_t                            base_i,
    input  zq_pkg::zq_round_t                            emit_round_i,
    input  zq_pkg::zq_counter_inc_t                      counter_inc_i,
    output logic                                         fw_req_o,
    output logic                                         fw_we_o,
    output logic                      [    ChannelW-1:0] fw_channel_o,
    output logic                      [      StateW-1:0] fw_state_o,
    output logic                      [      ParamW-1:0] fw_wdata_o,
    input  logic                      [      ParamW-1:0] fw_rdata_i,
    output logic                                         enable_o,
    output logic                                         restart_o,
    output logic                                         swap_req_o,
    output zq_pkg::zq_round_t                            round_start_o,
    output logic                      [    TimeoutW-1:0] timeout_o,
    output logic                      [      DepthW-1:0] depth_o,
    output zq_pkg::zq_map_entry_t     [Cfg.channels-1:0] map_o,
    output logic                      [      CountW-1:0] check_count_o,
    output logic                      [      CountW-1:0] data_count_o,
    output zq_pkg::zq_stats_ctrl_t                       stats_ctrl_o,
    input  zq_pkg::zq_stats_status_t                     stats_status_i,
    output zq_pkg::zq_stat_rd_req_t                      stats_rd_req_o,
    input  zq_pkg::zq_stat_rd_rsp_t                      stats_rd_rsp_i,
    output zq_pkg::zq_adc_cfg_t                          adc_cfg_o,
    output zq_pkg::zq_kernel_fw_req_t                    kernel_fw_o,
    // The IQ build has no kernel memory.
    /* verilator lint_off UNUSEDSIGNAL */
    input  zq_pkg::zq_kernel_fw_rsp_t                    kernel_fw_i,
    // The IQ build has no OUT_OF_STEP.
    input  logic                      [   Feedlines-1:0] out_of_step_set_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      [   Feedlines-1:0] out_of_step_clear_o
);

  import zq_pkg::*;

  localparam int unsigned AddrW = ZqAxilAddrW;
  localparam int unsigned DataW = ZqAxilDataW;
  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned MapSelectW = $clog2(Channels);
  localparam int unsigned StagedWords = 3;
  localparam int unsigned WordSelW = 2;
  localparam int unsigned CounterSelW = $clog2(ZqCounters);
  localparam int unsigned CounterEnd = 32'(ZqRegCounterBase) + 4 * ZqCounters;
  localparam logic [StateW-1:0] StateRefused = 2'd3;
  localparam logic [WordSelW-1:0] LastWord = 2'd3;

  // Address layout
  localparam int unsigned WordLsb = 2;
  localparam int unsigned MapLsb = WordLsb + ChannelW;
  localparam int unsigned ParamWordLsb = WordLsb;
  localparam int unsigned ParamStateLsb = ParamWordLsb + WordSelW;
  localparam int unsigned ParamChannelLsb = ParamStateLsb + StateW;
  localparam int unsigned ParamLsb = ParamChannelLsb + ChannelW;

  // Register fields
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlRestart = 1;
  localparam int unsigned CtrlClear = 2;
  localparam int unsigned SwapRequest = 0;

  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelBuild,
    SelCtrl,
    SelStatus,
    SelSwap,
    SelRSwap,
    SelRoundStart,
    SelTimeout,
    SelDepth,
    SelMapCounts,
    SelWindow,
    SelFbLatency,
    SelVersion,
    SelCounter,
    SelMap,
    SelParam,
    SelStats,
    SelAdc
  } sel_e;

  typedef enum logic [3:0] {
    StIdle,
    StAccept,
    StDecode,
    StLookup,
    StCheck,
    StCommit,
    StSettle,
    StFetch,
    StFetchWait,
    StFetchData,
    StStatWait,
    StAdcWait,
    StResp
  } state_e;

  typedef struct packed {
    sel_e                   sel;
    logic                   read_only;
    logic                   static_reg;
    logic                   shadow;      // reaches the shadow bank
    logic                   bad_value;   // refusal that needs only the written value
    logic [ChannelW-1:0]    channel;
    logic [StateW-1:0]      state;
    logic [WordSelW-1:0]    word;
    logic [CounterSelW-1:0] counter;
  } decode_t;

  state_e state_q;
  state_e state_d;

  // Request
  logic aw_ready_q;
  logic w_ready_q;
  logic ar_ready_q;
  logic write_q;
  logic [AddrW-1:0] addr_q;
  logic [DataW-1:0] wdata_q;
  logic full_strobe_q;
  logic take_write;
  logic take_read;

  // Decode and check
  decode_t decode;
  decode_t dec_q;
  logic [DataW-1:0] reg_rdata;
  logic [DataW-1:0] reg_rdata_q;
  logic collision;
  logic bad_access;
  logic counted;
  logic refused;
  logic ok_q;
  logic refused_q;

  // Response
  logic b_valid_q;
  logic r_valid_q;
  logic [1:0] resp_q;
  logic [DataW-1:0] rdata_q;

  // Control and static registers
  logic enable_q;
  logic enable_after_restart_q;
  logic restart_q;
  logic swap_req_q;
  logic clear_q;
  zq_round_t round_start_q;
  logic [TimeoutW-1:0] timeout_q;
  logic [DepthW-1:0] depth_q;
  logic [StagedWords-1:0][DataW-1:0] staging_q;
  logic fw_req_q;
  logic commit;

  // Units
  zq_map_entry_t old_entry;
  zq_map_entry_t new_entry;
  logic index_used;
  logic dense;
  logic map_wr;
  logic [DataW-1:0] counter_rdata;
  zq_counter_inc_t counter_inc;
  logic stats_hit;
  logic stats_read_only;
  logic stats_bad_value;
  logic stats_refused;
  logic stats_req;
  logic stats_ready;
  logic resp_start;
  logic [DataW-1:0] stats_rdata;
  logic adc_hit;
  logic adc_static;
  logic adc_shadow;
  logic adc_bad_value;
  logic adc_ready;
  logic [DataW-1:0] adc_rdata;
  logic bad_value;

  // REQUEST
  // Ready is raised one cycle after valid is seen, and only for the transaction chosen in idle.
  assign take_write = (state_q == StIdle) && axil_req_i.aw_valid && axil_req_i.w_valid;
  assign take_read  = (state_q == StIdle) && !take_write && axil_req_i.ar_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      ar_ready_q <= 1'b0;
    end else begin
      aw_ready_q <= take_write;
      w_ready_q  <= take_write;
      ar_ready_q <= take_read;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q       <= 1'b0;
      addr_q        <= '0;
      wdata_q       <= '0;
      full_strobe_q <= 1'b0;
    end else if (take_write) begin
      write_q       <= 1'b1;
      addr_q        <= axil_req_i.aw_addr;
      wdata_q       <= axil_req_i.w_data;
      full_strobe_q <= &axil_req_i.w_strb;
    end else if (take_read) begin
      write_q <= 1'b0;
      addr_q  <= axil_req_i.ar_addr;
    end
  end

  // DECODE
  always_comb begin
    decode = '0;
    decode.sel = SelNone;
    decode.channel = addr_q[WordLsb+:ChannelW];
    decode.counter = CounterSelW'((addr_q - ZqRegCounterBase) >> WordLsb);
    decode.state = addr_q[ParamStateLsb+:StateW];
    decode.word = addr_q[ParamWordLsb+:WordSelW];

    if (addr_q[WordLsb-1:0] == '0) begin
      unique case (addr_q)
        ZqRegId: decode.sel = SelId;
        ZqRegBuild: decode.sel = SelBuild;
        ZqRegCtrl: decode.sel = SelCtrl;
        ZqRegStatus: decode.sel = SelStatus;
        ZqRegSwap: decode.sel = SelSwap;
        ZqRegRSwap: decode.sel = SelRSwap;
        ZqRegRoundStart: decode.sel = SelRoundStart;
        ZqRegTimeout: decode.sel = SelTimeout;
        ZqRegDepth: decode.sel = SelDepth;
        ZqRegMapCounts: decode.sel = SelMapCounts;
        ZqRegWindow: decode.sel = SelWindow;
        ZqRegFbLatency: decode.sel = SelFbLatency;
        ZqRegVersion: decode.sel = SelVersion;
        default: begin
          if ((addr_q >= ZqRegCounterBase) && (32'(addr_q) < CounterEnd)) begin
            decode.sel = SelCounter;
          end else if ((addr_q[AddrW-1:MapLsb] == ZqRegMapBase[AddrW-1:MapLsb]) &&
                       (int'(addr_q[WordLsb+:ChannelW]) < Channels)) begin
            decode.sel = SelMap;
          end else if ((addr_q[AddrW-1:ParamLsb] == ZqRegParamBase[AddrW-1:ParamLsb]) &&
                       (int'(addr_q[ParamChannelLsb+:ChannelW]) < Channels)) begin
            decode.sel = SelParam;
            decode.channel = addr_q[ParamChannelLsb+:ChannelW];
          end else if (stats_hit) begin
            decode.sel = SelStats;
          end else if (adc_hit) begin
            decode.sel = SelAdc;
          end
        end
      endcase
    end

    unique case (decode.sel)
      SelId, SelBuild, SelStatus, SelRSwap, SelMapCounts, SelWindow, SelFbLatency, SelVersion,
          SelCounter:
      decode.read_only = 1'b1;
      SelStats: decode.read_only = stats_read_only;
      default: decode.read_only = 1'b0;
    endcase

    unique case (decode.sel)
      SelRoundStart, SelTimeout, SelDepth, SelMap: decode.static_reg = 1'b1;
      SelAdc: decode.static_reg = adc_static;
      default: decode.static_reg = 1'b0;
    endcase

    unique case (decode.sel)
      SelParam: decode.shadow = 1'b1;
      SelAdc:   decode.shadow = adc_shadow;
      default:  decode.shadow = 1'b0;
    endcase

    unique case (decode.sel)
      SelTimeout: decode.bad_value = write_q && (wdata_q[TimeoutW-1:0] == '0);
      SelDepth:
      decode.bad_value = write_q && ((wdata_q[DepthW-1:0] == '0) ||
          (int'(wdata_q[DepthW-1:0]) > int'(Cfg.max_depth)));
      SelParam: decode.bad_value = decode.state == StateRefused;
      SelStats: decode.bad_value = stats_bad_value;
      default: decode.bad_value = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q <= '0;
    end else if (state_q == StAccept) begin
      dec_q <= decode;
    end
  end

  // READ DATA OF THE PLAIN REGISTERS
  always_comb begin
    reg_rdata = '0;
    unique case (dec_q.sel)
      SelId:         reg_rdata = ZqIdValue;
      SelBuild: begin
        reg_rdata[7:0]   = Cfg.build;
        reg_rdata[15:8]  = 8'(Cfg.lanes);
        reg_rdata[31:16] = 16'(Cfg.channels);
      end
      SelCtrl:       reg_rdata[CtrlEnable] = enable_q;
      SelStatus:     reg_rdata[3:0] = {active_bank_i, swap_pending_i, drained_i, enable_q};
      SelSwap:       reg_rdata[SwapRequest] = swap_pending_i;
      SelRSwap:      reg_rdata[ZqRoundW-1:0] = r_swap_i;
      SelRoundStart: reg_rdata[ZqRoundW-1:0] = round_start_q;
      SelTimeout:    reg_rdata[TimeoutW-1:0] = timeout_q;
      SelDepth:      reg_rdata[DepthW-1:0] = depth_q;
      SelMapCounts: begin
        reg_rdata[CountW-1:0] = check_count_o;
        reg_rdata[16+:CountW] = data_count_o;
      end
      SelWindow:     reg_rdata = {emit_round_i, base_i};
      SelFbLatency:  reg_rdata[7:0] = 8'((Cfg.build == ZqBuildAdc) ? ZqAdcFbLatency : ZqFbLatency);
      SelVersion:    reg_rdata[15:0] = {ZqVersionMajor, ZqVersionMinor};
      default:       reg_rdata = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rdata_q <= '0;
    end else begin
      reg_rdata_q <= reg_rdata;
    end
  end

  // CHECK
  assign new_entry = zq_map_entry_t'(wdata_q);

  assign collision = new_entry.enable && index_used &&
      !(old_entry.enable && (old_entry.role == new_entry.role) &&
        (old_entry.index == new_entry.index));

  assign bad_access = (dec_q.sel == SelNone) || (write_q && (!full_strobe_q || dec_q.read_only));

  // The ADC range checks are registered and ready three cycles after the address, so by the check.
  assign bad_value = dec_q.bad_value || adc_bad_value;

  // Refusals counted in CNT_REFUSED
  assign counted = !bad_access && !bad_value && (
      (write_q && dec_q.static_reg && !drained_i) ||
      (dec_q.shadow && swap_pending_i) ||
      (write_q && (dec_q.sel == SelSwap) && wdata_q[SwapRequest] && swap_pending_i) ||
      ((dec_q.sel == SelStats) && stats_refused));

  always_comb begin
    refused = bad_access || counted || bad_value;
    if (write_q) begin
      unique case (dec_q.sel)
        SelMap: refused = refused || collision;
        SelCtrl:
        refused = refused || (wdata_q[CtrlEnable] && !dense) ||
            (wdata_q[CtrlRestart] && !drained_i);
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_q      <= 1'b0;
      refused_q <= 1'b0;
    end else begin
      ok_q      <= (state_q == StCheck) && !refused;
      refused_q <= (state_q == StCheck) && counted;
    end
  end

  // COMMIT
  assign commit = (state_q == StCommit) && ok_q;
  assign map_wr = commit && (dec_q.sel == SelMap);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q               <= 1'b0;
      enable_after_restart_q <= 1'b0;
      restart_q              <= 1'b0;
      swap_req_q             <= 1'b0;
      clear_q                <= 1'b0;
      round_start_q          <= '0;
      timeout_q              <= ZqTimeoutReset;
      depth_q                <= DepthW'(Cfg.max_depth);
      staging_q              <= '0;
      fw_req_q               <= 1'b0;
    end else begin
      restart_q              <= 1'b0;
      swap_req_q             <= 1'b0;
      clear_q                <= 1'b0;
      fw_req_q               <= 1'b0;
      enable_after_restart_q <= 1'b0;

      // Enable follows the restart pulse by one cycle.
      if (enable_after_restart_q) begin
        enable_q <= 1'b1;
      end

      if (commit) begin
        unique case (dec_q.sel)
          SelCtrl: begin
            enable_q <= wdata_q[CtrlEnable] && !wdata_q[CtrlRestart];
            enable_after_restart_q <= wdata_q[CtrlEnable] && wdata_q[CtrlRestart];
            restart_q <= wdata_q[CtrlRestart];
            clear_q <= wdata_q[CtrlClear];
          end
          SelSwap: swap_req_q <= wdata_q[SwapRequest];
          SelRoundStart: round_start_q <= wdata_q[ZqRoundW-1:0];
          SelTimeout: timeout_q <= wdata_q[TimeoutW-1:0];
          SelDepth: depth_q <= wdata_q[DepthW-1:0];
          SelParam: begin
            if (dec_q.word == LastWord) begin
              fw_req_q <= 1'b1;
            end else begin
              staging_q[dec_q.word] <= wdata_q;
            end
          end
          default: ;
        endcase
      end

      // Window read request, answered two cycles later on fw_rdata_i
      if ((state_q == StCheck) && !write_q && !refused && (dec_q.sel == SelParam)) begin
        fw_req_q <= 1'b1;
      end
    end
  end

  // SEQUENCE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (take_write || take_read) begin
          state_d = StAccept;
        end
      end
      StAccept: state_d = StDecode;
      StDecode: state_d = StLookup;
      StLookup: state_d = StCheck;
      StCheck: begin
        if (write_q) begin
          state_d = StCommit;
        end else if (!refused && (dec_q.sel == SelParam)) begin
          state_d = StFetch;
        end else if (!refused && (dec_q.sel == SelStats)) begin
          state_d = StStatWait;
        end else if (!refused && (dec_q.sel == SelAdc)) begin
          state_d = StAdcWait;
        end else begin
          state_d = StResp;
        end
      end
      StCommit: state_d = StSettle;
      StSettle: begin
        if (stats_ready && adc_ready) begin
          state_d = StResp;
        end
      end
      StFetch: state_d = StFetchWait;
      StFetchWait: state_d = StFetchData;
      StFetchData: state_d = StResp;
      StStatWait: begin
        if (stats_ready) begin
          state_d = StResp;
        end
      end
      StAdcWait: begin
        if (adc_ready) begin
          state_d = StResp;
        end
      end
      StResp: begin
        if ((b_valid_q && axil_req_i.b_ready) || (r_valid_q && axil_req_i.r_ready)) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
      resp_q    <= ZqRespOkay;
      rdata_q   <= '0;
    end else begin
      if (state_q == StCheck) begin
        resp_q  <= refused ? ZqRespSlverr : ZqRespOkay;
        rdata_q <= '0;
        if (!refused) begin
          unique case (dec_q.sel)
            SelCounter: rdata_q <= counter_rdata;
            SelMap: rdata_q <= old_entry;
            default: rdata_q <= reg_rdata_q;
          endcase
        end
      end
      if (state_q == StFetchData) begin
        rdata_q <= fw_rdata_i[dec_q.word*DataW+:DataW];
      end
      if ((state_q == StStatWait) && stats_ready) begin
        rdata_q <= stats_rdata;
      end
      if ((state_q == StAdcWait) && adc_ready) begin
        rdata_q <= adc_rdata;
      end

      if (state_d == StResp && state_q != StResp) begin
        b_valid_q <= write_q;
        r_valid_q <= !write_q;
      end else if (state_q == StResp && state_d == StIdle) begin
        b_valid_q <= 1'b0;
        r_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    axil_rsp_o          = '0;
    axil_rsp_o.aw_ready = aw_ready_q;
    axil_rsp_o.w_ready  = w_ready_q;
    axil_rsp_o.ar_ready = ar_ready_q;
    axil_rsp_o.b_valid  = b_valid_q;
    axil_rsp_o.b_resp   = resp_q;
    axil_rsp_o.r_valid  = r_valid_q;
    axil_rsp_o.r_data   = rdata_q;
    axil_rsp_o.r_resp   = resp_q;
  end

  // CHANNEL MAP
  zq_channel_map #(
      .Cfg(Cfg)
  ) u_channel_map (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .channel_i    (dec_q.channel[MapSelectW-1:0]),
      .entry_i      (new_entry),
      .wr_i         (map_wr),
      .old_entry_o  (old_entry),
      .index_used_o (index_used),
      .map_o        (map_o),
      .check_count_o(check_count_o),
      .data_count_o (data_count_o),
      .dense_o      (dense)
  );

  // STATISTICS
  // A statistics access is performed when a read passes its check or a write commits.
  assign stats_req = (dec_q.sel == SelStats) &&
      (((state_q == StCheck) && !write_q && !refused) || commit);
  assign resp_start = (state_d == StResp) && (state_q != StResp);

  zq_regfile_stats #(
      .Cfg(Cfg)
  ) u_stats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .addr_i      (addr_q),
      .write_i     (write_q),
      .wdata_i     (wdata_q),
      .hit_o       (stats_hit),
      .read_only_o (stats_read_only),
      .bad_value_o (stats_bad_value),
      .refused_o   (stats_refused),
      .req_i       (stats_req),
      .resp_start_i(resp_start),
      .ready_o     (stats_ready),
      .rdata_o     (stats_rdata),
      .ctrl_o      (stats_ctrl_o),
      .status_i    (stats_status_i),
      .rd_req_o    (stats_rd_req_o),
      .rd_rsp_i    (stats_rd_rsp_i)
  );

  // ADC SETTINGS
  if (Cfg.build == ZqBuildAdc) begin : g_adc
    logic adc_req;

    assign adc_req = (dec_q.sel == SelAdc) &&
        (((state_q == StCheck) && !write_q && !refused) || commit);

    zq_regfile_adc #(
        .Cfg(Cfg)
    ) u_adc (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .addr_i       (addr_q),
        .write_i      (write_q),
        .wdata_i      (wdata_q),
        .timeout_i    (timeout_q),
        .active_bank_i(active_bank_i),
        .hit_o        (adc_hit),
        .static_o     (adc_static),
        .shadow_o     (adc_shadow),
        .bad_value_o  (adc_bad_value),
        .req_i        (adc_req),
        .ready_o      (adc_ready),
        .rdata_o      (adc_rdata),
        .adc_cfg_o    (adc_cfg_o),
        .kernel_fw_o  (kernel_fw_o),
        .kernel_fw_i  (kernel_fw_i),
        .set_i        (out_of_step_set_i),
        .clear_o      (out_of_step_clear_o)
    );
  end else begin : g_no_adc
    assign adc_hit = 1'b0;
    assign adc_static = 1'b0;
    assign adc_shadow = 1'b0;
    assign adc_bad_value = 1'b0;
    assign adc_ready = 1'b1;
    assign adc_rdata = '0;
    assign adc_cfg_o = '0;
    assign kernel_fw_o = '0;
    assign out_of_step_clear_o = '0;
  end

  // COUNTERS
  always_comb begin
    counter_inc = counter_inc_i;
    counter_inc[ZqCntRefused] = counter_inc_i[ZqCntRefused] + zq_inc_t'(refused_q);
  end

  zq_counters u_counters (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_q),
      .inc_i     (counter_inc),
      .rd_index_i(dec_q.counter),
      .rd_data_o (counter_rdata)
  );

  // OUTPUTS
  assign enable_o = enable_q;
  assign restart_o = restart_q;
  assign swap_req_o = swap_req_q;
  assign round_start_o = round_start_q;
  assign timeout_o = timeout_q;
  assign depth_o = depth_q;
  assign fw_req_o = fw_req_q;
  assign fw_we_o = write_q;
  assign fw_channel_o = dec_q.channel;
  assign fw_state_o = dec_q.state;
  assign fw_wdata_o = {wdata_q, staging_q};

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose.
  /* verilator lint_off SYNCASYNCNET */
  logic aw_hs;
  logic w_hs;
  logic ar_hs;
  logic b_hs;
  logic r_hs;
  logic outstanding_q;

  assign aw_hs = axil_req_i.aw_valid && axil_rsp_o.aw_ready;
  assign w_hs  = axil_req_i.w_valid && axil_rsp_o.w_ready;
  assign ar_hs = axil_req_i.ar_valid && axil_rsp_o.ar_ready;
  assign b_hs  = axil_rsp_o.b_valid && axil_req_i.b_ready;
  assign r_hs  = axil_rsp_o.r_valid && axil_req_i.r_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
    end else if (aw_hs || ar_hs) begin
      outstanding_q <= 1'b1;
    end else if (b_hs || r_hs) begin
      outstanding_q <= 1'b0;
    end
  end

  // MANAGER SIDE
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axil_req_i.aw_valid && !axil_rsp_o.aw_ready |=> axil_req_i.aw_valid &&
      $stable(
      axil_req_i.aw_addr
  ))
  else $error("zq_regfile: aw_valid dropped or aw_addr changed before aw_ready");

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axil_req_i.w_valid && !axil_rsp_o.w_ready |=> axil_req_i.w_valid &&
      $stable(
      axil_req_i.w_data
  ) && $stable(
      axil_req_i.w_strb
  ))
  else $error("zq_regfile: w_valid dropped or write data changed before w_ready");

  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axil_req_i.ar_valid && !axil_rsp_o.ar_ready |=> axil_req_i.ar_valid &&
      $stable(
      axil_req_i.ar_addr
  ))
  else $error("zq_regfile: ar_valid dropped or ar_addr changed before ar_ready");

  // SUBORDINATE SIDE
  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axil_rsp_o.b_valid && !axil_req_i.b_ready |=> axil_rsp_o.b_valid &&
      $stable(
      axil_rsp_o.b_resp
  ))
  else $error("zq_regfile: write response changed before b_ready");

  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axil_rsp_o.r_valid && !axil_req_i.r_ready |=> axil_rsp_o.r_valid &&
      $stable(
      axil_rsp_o.r_data
  ) && $stable(
      axil_rsp_o.r_resp
  ))
  else $error("zq_regfile: read response changed before r_ready");

  a_write_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_hs == w_hs)
  else $error("zq_regfile: address and data of a write accepted apart");

  a_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (aw_hs || ar_hs) |-> !outstanding_q && !(aw_hs && ar_hs))
  else $error("zq_regfile: second transaction accepted while one is outstanding");

  a_response_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (axil_rsp_o.b_valid || axil_rsp_o.r_valid) |-> outstanding_q &&
      !(axil_rsp_o.b_valid && axil_rsp_o.r_valid))
  else $error("zq_regfile: response without a transaction");

  // PULSES
  a_restart_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_o |=> !restart_o)
  else $error("zq_regfile: restart_o longer than one cycle");

  a_swap_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_req_o |=> !swap_req_o)
  else $error("zq_regfile: swap_req_o longer than one cycle");

  a_fw_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fw_req_o |=> !fw_req_o)
  else $error("zq_regfile: fw_req_o longer than one cycle");

  a_fw_idle_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fw_req_o |-> !swap_pending_i)
  else $error("zq_regfile: parameter window access while a swap is pending");

  a_kernel_idle_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kernel_fw_o.req |-> !swap_pending_i)
  else $error("zq_regfile: kernel memory access while a swap is pending");

  // RESET
  logic reset_seen;

  zq_reset_seen u_reset_seen (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seen_o(reset_seen)
  );

  logic handshake_high;

  assign handshake_high = axil_rsp_o.aw_ready || axil_rsp_o.w_ready || axil_rsp_o.ar_ready ||
      axil_rsp_o.b_valid || axil_rsp_o.r_valid;

  a_quiet_in_reset :
  assert property (@(posedge clk_i) reset_seen && !rst_ni |-> !handshake_high)
  else $error("zq_regfile: handshake signal high in reset");

  // RESPONSES
  a_resp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (axil_rsp_o.b_valid || axil_rsp_o.r_valid) |-> resp_q inside {ZqRespOkay, ZqRespSlverr})
  else $error("zq_regfile: response neither OKAY nor SLVERR");

  a_refused_read_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axil_rsp_o.r_valid && (axil_rsp_o.r_resp == ZqRespSlverr) |-> axil_rsp_o.r_data == '0)
  else $error("zq_regfile: refused read returns data");

  // STATE RULES
  a_static_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit && dec_q.static_reg |-> drained_i)
  else $error("zq_regfile: static register written while not drained");

  a_enable_dense :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(enable_q) |-> $past(dense))
  else $error("zq_regfile: enabled with a channel map that is not dense");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
