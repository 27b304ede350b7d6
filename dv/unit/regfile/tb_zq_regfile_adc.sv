// Unit testbench of the register file in the ADC build, with a kernel memory responder.
module tb_zq_regfile_adc;

  import zq_pkg::*;

  localparam zq_cfg_t Cfg = ZqCfgAdc;
  localparam int Channels = 32;
  localparam int Feedlines = 4;
  localparam int Tones = 8;
  localparam int Taps = 256;
  localparam int RandomTransactions = 3000;

  // Addresses as listed in the register map
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrBuild = 16'h0004;
  localparam logic [15:0] AddrCtrl = 16'h0008;
  localparam logic [15:0] AddrSwap = 16'h0010;
  localparam logic [15:0] AddrRoundStart = 16'h0018;
  localparam logic [15:0] AddrTimeout = 16'h001C;
  localparam logic [15:0] AddrDepth = 16'h0020;
  localparam logic [15:0] AddrFbLatency = 16'h002C;
  localparam logic [15:0] AddrVersion = 16'h0030;
  localparam logic [15:0] AddrCntRefused = 16'h0078;
  localparam logic [15:0] AddrFeedline = 16'h0200;
  localparam logic [15:0] AddrKernelLen = 16'h0210;
  localparam logic [15:0] AddrKernelSelect = 16'h0220;
  localparam logic [15:0] AddrKernelData = 16'h0224;
  localparam logic [15:0] AddrOutOfStep = 16'h0228;
  localparam logic [15:0] AddrOutShift = 16'h0280;
  localparam logic [15:0] AddrFreq = 16'h0300;
  localparam logic [15:0] AddrPhase = 16'h0380;
  localparam logic [15:0] AddrMap = 16'h0400;
  localparam logic [15:0] AddrParam = 16'h4000;

  localparam logic [1:0] Okay = 2'd0;
  localparam logic [1:0] Slverr = 2'd2;
  localparam logic [31:0] BuildValue = 32'h0020_0401;
  localparam logic [31:0] FbLatencyValue = 32'd35;
  localparam logic [31:0] VersionValue = 32'h0000_0100;  // release 1.0
  localparam logic [31:0] FeedlineReset = 32'h0000_3C04;  // D 4, B 60
  localparam logic [31:0] FeedlineFields = 32'h1F07_FF7F;
  localparam logic [31:0] SelectFields = 32'h0000_37FF;
  localparam logic [31:0] MapFields = 32'h8001_FFFF;
  localparam int TimeoutMargin = 64;
  localparam logic [31:0] Clear = 32'h4;

  // DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  zq_axil_req_t req;
  zq_axil_rsp_t rsp;
  logic drained;
  logic swap_pending;
  logic active_bank;
  zq_counter_inc_t inc;
  logic fw_req;
  logic fw_we;
  logic [7:0] fw_channel;
  logic [1:0] fw_state;
  logic [127:0] fw_wdata;
  logic [127:0] fw_rdata;
  logic enable;
  logic restart;
  logic swap_req;
  zq_round_t round_start;
  logic [23:0] timeout;
  logic [4:0] depth;
  zq_map_entry_t [Channels-1:0] map;
  logic [8:0] check_count;
  logic [8:0] data_count;
  zq_stats_ctrl_t stats_ctrl;
  zq_stat_rd_req_t stats_rd_req;
  zq_adc_cfg_t adc_cfg;
  zq_kernel_fw_req_t kernel_req;
  zq_kernel_fw_rsp_t kernel_rsp;
  logic [Feedlines-1:0] out_of_step_set = '0;
  logic [Feedlines-1:0] out_of_step_clear;

  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  zq_regfile #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .axil_req_i    (req),
      .axil_rsp_o    (rsp),
      .drained_i     (drained),
      .swap_pending_i(swap_pending),
      .active_bank_i (active_bank),
      .r_swap_i      (16'h1234),
      .base_i        (16'h0102),
      .emit_round_i  (16'h0304),
      .counter_inc_i (inc),
      .fw_req_o      (fw_req),
      .fw_we_o       (fw_we),
      .fw_channel_o  (fw_channel),
      .fw_state_o    (fw_state),
      .fw_wdata_o    (fw_wdata),
      .fw_rdata_i    (fw_rdata),
      .enable_o      (enable),
      .restart_o     (restart),
      .swap_req_o    (swap_req),
      .round_start_o (round_start),
      .timeout_o     (timeout),
      .depth_o       (depth),
      .map_o         (map),
      .check_count_o (check_count),
      .data_count_o  (data_count),
      .stats_ctrl_o  (stats_ctrl),
      .stats_status_i('0),
      .stats_rd_req_o(stats_rd_req),
      .stats_rd_rsp_i('0),
      .adc_cfg_o     (adc_cfg),
      .kernel_fw_o   (kernel_req),
      .kernel_fw_i   (kernel_rsp),
      .out_of_step_set_i(out_of_step_set),
      .out_of_step_clear_o(out_of_step_clear)
  );

  assign fw_rdata = {4{32'hC0DE_0000}};

  // CHECKS
  int errors = 0;
  int checks = 0;
  int n_write_ok = 0;
  int n_range_refused = 0;
  int n_counted = 0;
  int n_kernel_writes = 0;
  int n_kernel_reads = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // MONITOR
  longint cycle = 0;
  longint b_first_cycle;
  bit b_seen;
  longint r_first_cycle;
  bit r_seen;

  always @(posedge clk) begin
    if (rst_ni) begin
      if (rsp.b_valid && !b_seen) begin
        b_seen = 1'b1;
        b_first_cycle = cycle;
      end
      if (rsp.r_valid && !r_seen) begin
        r_seen = 1'b1;
        r_first_cycle = cycle;
      end
    end
    cycle = cycle + 1;
  end

  always @(posedge clk) begin
    if (!rst_ni) begin
      check(!rsp.aw_ready && !rsp.w_ready && !rsp.ar_ready, "ready while in reset");
      check(!rsp.b_valid && !rsp.r_valid, "response while in reset");
      check(!kernel_req.req, "kernel request while in reset");
    end
  end

  // OUT_OF_STEP SETS AND CLEARS
  // The tagger's set pulses come from here, either between transactions or in the cycle of a
  // clear pulse, which is seen at the falling edge and answered before the next rising one.
  int n_clear_pulses = 0;
  logic [Feedlines-1:0] last_clear;
  logic [Feedlines-1:0] set_on_clear = '0;
  int n_set_wins = 0;

  always @(posedge clk) begin
    if (rst_ni && out_of_step_clear != '0) begin
      n_clear_pulses++;
      last_clear = out_of_step_clear;
      if ((out_of_step_set & out_of_step_clear) != '0) n_set_wins++;
    end
  end

  logic [Feedlines-1:0] set_request = '0;

  always @(negedge clk) begin
    out_of_step_set = set_request;
    m_out_of_step |= set_request;
    set_request = '0;
    if (rst_ni && out_of_step_clear != '0 && set_on_clear != '0) begin
      out_of_step_set |= set_on_clear;
      m_out_of_step |= set_on_clear;
      set_on_clear = '0;
    end
  end

  task automatic pulse_set(input logic [Feedlines-1:0] bits);
    set_request = bits;
    wait (set_request == '0);
    @(negedge clk);
  endtask

  // KERNEL MEMORY RESPONDER
  // The memory of bank b, feedline f holds one 256-bit word per tap. A request is served at the
  // shadow bank, and its done pulse comes 1 to 4 cycles after it. The read data is random until
  // the done pulse and held from then on. Unwritten words hold a pattern of their address.
  logic [255:0] kernel_mem[int];
  bit k_busy = 1'b0;
  bit k_stall = 1'b0;  // never answer, for the reset test
  longint k_due;
  zq_kernel_fw_req_t k_req_q;
  logic k_bank_q;
  int n_kernel_req;
  longint k_req_cycle;
  longint k_done_cycle;
  zq_tap_t k_rdata_q;
  int k_key;
  logic [255:0] k_word;

  function automatic int kernel_key(input logic bank, input logic [1:0] feedline,
                                    input logic [7:0] tap);
    return {bank, feedline, tap};
  endfunction

  function automatic logic [255:0] kernel_word(input int key);
    logic [255:0] w;
    if (kernel_mem.exists(key)) return kernel_mem[key];
    for (int t = 0; t < Tones; t++) w[32*t+:32] = 32'(key * 977 + t * 131) * 32'h9E37_79B9;
    return w;
  endfunction

  initial kernel_rsp = '0;

  always @(negedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      k_busy = 1'b0;
      kernel_rsp.done <= 1'b0;
    end else begin
      kernel_rsp.done <= 1'b0;
      if (kernel_req.req) begin
        check(!k_busy, "kernel request while one is outstanding");
        check(!swap_pending, "kernel request while a swap is pending");
        k_req_q = kernel_req;
        k_bank_q = !active_bank;
        k_busy = 1'b1;
        k_due = cycle + longint'($urandom_range(4, 1));
        k_req_cycle = cycle;
        n_kernel_req++;
      end else if (k_busy && !k_stall && cycle == k_due) begin
        k_key  = kernel_key(k_bank_q, k_req_q.feedline, k_req_q.tap);
        k_word = kernel_word(k_key);
        if (k_req_q.we) begin
          k_word[32*k_req_q.tone+:32] = k_req_q.wdata;
          kernel_mem[k_key] = k_word;
        end
        k_rdata_q = k_word[32*k_req_q.tone+:32];
        kernel_rsp.done <= 1'b1;
        k_busy = 1'b0;
        k_done_cycle = cycle;
      end
      kernel_rsp.rdata <= (k_busy || k_stall) ? zq_tap_t'($urandom) : k_rdata_q;
    end
  end

  // REGISTER MODEL
  logic [31:0] m_feedline[Feedlines];
  logic [8:0] m_kernel_len[2][Feedlines];
  logic [5:0] m_out_shift[2][Channels];
  logic [31:0] m_freq[Channels];
  logic [31:0] m_phase[Channels];
  logic [31:0] m_map[Channels];
  logic [Feedlines-1:0] m_out_of_step;
  logic [31:0] m_select;
  logic [23:0] m_timeout;
  logic [31:0] m_refused;

  typedef struct {
    logic [1:0]  resp;
    logic [31:0] data;
    bit          data_known;  // read data modelled here
    logic [3:0]  clear;       // OUT_OF_STEP clear pulse
    bit          counted;
    bit          kernel;
    bit          kernel_we;
    logic [1:0]  kernel_feedline;
    logic [7:0]  kernel_tap;
    logic [2:0]  kernel_tone;
    logic [31:0] kernel_wdata;
  } expect_t;

  typedef enum {
    KindUnlisted,
    KindTimeout,
    KindFeedline,
    KindKernelLen,
    KindKernelSelect,
    KindKernelData,
    KindOutShift,
    KindFreq,
    KindPhase,
    KindMap,
    KindOutOfStep,
    KindReadOnly,
    KindOther
  } kind_e;

  function automatic kind_e classify(input logic [15:0] addr);
    int a = int'(addr);
    if (a % 4 != 0) return KindUnlisted;
    if (addr == AddrTimeout) return KindTimeout;
    if (a >= int'(AddrFeedline) && a < int'(AddrFeedline) + 16) return KindFeedline;
    if (a >= int'(AddrKernelLen) && a < int'(AddrKernelLen) + 16) return KindKernelLen;
    if (addr == AddrKernelSelect) return KindKernelSelect;
    if (addr == AddrKernelData) return KindKernelData;
    if (addr == AddrOutOfStep) return KindOutOfStep;
    if (a >= int'(AddrOutShift) && a < int'(AddrOutShift) + 4 * Channels) return KindOutShift;
    if (a >= int'(AddrFreq) && a < int'(AddrFreq) + 4 * Channels) return KindFreq;
    if (a >= int'(AddrPhase) && a < int'(AddrPhase) + 4 * Channels) return KindPhase;
    if (addr inside {AddrId, AddrBuild, 16'h000C, 16'h0014, 16'h0024, 16'h0028, AddrFbLatency,
                     AddrVersion} ||
        (a >= 16'h0040 && a < 16'h0088))
      return KindReadOnly;
    if (a <= int'(AddrFbLatency)) return KindOther;
    if (a >= int'(AddrMap) && a < int'(AddrMap) + 4 * Channels) return KindMap;
    if (a >= int'(AddrParam) && a < int'(AddrParam) + 64 * Channels) return KindOther;
    return KindUnlisted;
  endfunction

  function automatic int window_cycles(input logic [31:0] feedline_word);
    int w = int'(feedline_word[6:0]) * int'(feedline_word[18:8]);
    return (w + 3) / 4;
  endfunction

  function automatic int timeout_floor();
    int longest = 0;
    foreach (m_feedline[f])
    if (window_cycles(m_feedline[f]) > longest) longest = window_cycles(m_feedline[f]);
    return longest + TimeoutMargin;
  endfunction

  function automatic bit feedline_legal(input logic [31:0] data);
    int d = int'(data[6:0]);
    int b = int'(data[18:8]);
    return d >= 4 && d <= 64 && b >= 1 && d * b >= 240 && d * b <= 4800 && window_cycles(
        data
    ) + TimeoutMargin <= int'(m_timeout);
  endfunction

  function automatic void model_reset();
    foreach (m_feedline[f]) m_feedline[f] = FeedlineReset;
    foreach (m_kernel_len[b, f]) m_kernel_len[b][f] = 9'd1;
    foreach (m_out_shift[b, c]) m_out_shift[b][c] = '0;
    foreach (m_freq[c]) m_freq[c] = '0;
    foreach (m_phase[c]) m_phase[c] = '0;
    foreach (m_map[c]) m_map[c] = '0;
    m_out_of_step = '0;
    m_select  = '0;
    m_timeout = 24'h01_0000;
    m_refused = '0;
  endfunction

  function automatic expect_t blank_expect(input logic [1:0] resp);
    return
    '{
        resp: resp,
        data: '0,
        data_known: 1'b1,
        clear: '0,
        kernel_feedline: '0,
        kernel_tap: '0,
        kernel_tone: '0,
        kernel_wdata: '0,
        default: 1'b0
    }
    ;
  endfunction

  // Only the ADC registers and TIMEOUT are modelled in full; the others are written here only
  // with values that the IQ rules accept.
  function automatic expect_t model_write(input logic [15:0] addr, input logic [31:0] data,
                                          input logic [3:0] strb);
    expect_t e = blank_expect(Slverr);
    kind_e kind = classify(addr);
    int f = int'(addr[3:2]);
    int c = int'(addr[6:2]);
    int map_channel = (int'(addr) - int'(AddrMap)) / 4;
    logic shadow = !active_bank;
    bit range_bad;
    bit is_static;
    bit is_shadow;

    if (kind inside {KindUnlisted, KindReadOnly} || strb != 4'hF) return e;

    // Range rules, not counted
    unique case (kind)
      KindTimeout: range_bad = data[23:0] == 0 || int'(data[23:0]) < timeout_floor();
      KindFeedline: range_bad = !feedline_legal(data);
      KindKernelLen: range_bad = data[8:0] == 0 || data[8:0] > 9'd256;
      KindOutShift: range_bad = data[5:0] > 6'd47;
      default: range_bad = 1'b0;
    endcase
    if (range_bad) return e;

    // State rules, counted
    is_static = kind inside {KindTimeout, KindFeedline, KindFreq, KindPhase, KindMap};
    is_shadow = kind inside {KindKernelLen, KindKernelData, KindOutShift};
    if ((is_static && !drained) || (is_shadow && swap_pending)) begin
      e.counted = 1'b1;
      m_refused++;
      return e;
    end

    e.resp = Okay;
    unique case (kind)
      KindTimeout: m_timeout = data[23:0];
      KindFeedline: m_feedline[f] = data & FeedlineFields;
      KindKernelLen: m_kernel_len[shadow][f] = data[8:0];
      KindKernelSelect: m_select = data & SelectFields;
      KindKernelData: begin
        e.kernel = 1'b1;
        e.kernel_we = 1'b1;
        e.kernel_wdata = data;
      end
      KindOutShift: m_out_shift[shadow][c] = data[5:0];
      KindFreq: m_freq[c] = data;
      KindPhase: m_phase[c] = data;
      KindOutOfStep: begin
        e.clear = data[Feedlines-1:0];
        m_out_of_step &= ~data[Feedlines-1:0];
      end
      KindMap: begin
        // Index collisions are not modelled here, and entries stay disabled.
        if (data[31]) $fatal(1, "tb_zq_regfile_adc: enabled map entry written");
        m_map[map_channel] = data & MapFields;
      end
      default: begin
        if (addr == AddrCtrl && data[2]) m_refused = '0;
      end
    endcase
    if (e.kernel) begin
      e.kernel_feedline = m_select[13:12];
      e.kernel_tap = m_select[7:0];
      e.kernel_tone = m_select[10:8];
    end
    return e;
  endfunction

  function automatic expect_t model_read(input logic [15:0] addr);
    expect_t e = blank_expect(Okay);
    kind_e kind = classify(addr);
    int f = int'(addr[3:2]);
    int c = int'(addr[6:2]);
    logic shadow = !active_bank;
    logic [255:0] word;

    if (kind == KindUnlisted) begin
      e.resp = Slverr;
      return e;
    end
    if (kind inside {KindKernelLen, KindKernelData, KindOutShift} && swap_pending) begin
      e.resp = Slverr;
      e.counted = 1'b1;
      m_refused++;
      return e;
    end
    unique case (kind)
      KindTimeout: e.data = {8'd0, m_timeout};
      KindFeedline: e.data = m_feedline[f];
      KindKernelLen: e.data = {23'd0, m_kernel_len[shadow][f]};
      KindKernelSelect: e.data = m_select;
      KindKernelData: begin
        e.kernel = 1'b1;
        e.kernel_feedline = m_select[13:12];
        e.kernel_tap = m_select[7:0];
        e.kernel_tone = m_select[10:8];
        word = kernel_word(kernel_key(shadow, e.kernel_feedline, e.kernel_tap));
        e.data = word[32*e.kernel_tone+:32];
      end
      KindOutShift: e.data = {26'd0, m_out_shift[shadow][c]};
      KindFreq: e.data = m_freq[c];
      KindPhase: e.data = m_phase[c];
      KindMap: e.data = m_map[(int'(addr)-int'(AddrMap))/4];
      KindOutOfStep: e.data = 32'(m_out_of_step);
      default: begin
        unique case (addr)
          AddrId: e.data = 32'h5A51_5244;
          AddrBuild: e.data = BuildValue;
          AddrFbLatency: e.data = FbLatencyValue;
          AddrVersion: e.data = VersionValue;
          AddrCntRefused: e.data = m_refused;
          default: e.data_known = 1'b0;
        endcase
      end
    endcase
    return e;
  endfunction

  `include "tb_zq_regfile_axil.svh"

  // CHECKED TRANSACTIONS
  function automatic void check_outputs(input string where);
    check(timeout == m_timeout, $sformatf("%s: timeout_o %h, expected %h", where, timeout, m_timeout
          ));
    for (int f = 0; f < Feedlines; f++) begin
      check(
          adc_cfg.feedline[f].decim == m_feedline[f][6:0] &&
                adc_cfg.feedline[f].boxcars == m_feedline[f][18:8] &&
                adc_cfg.feedline[f].align == m_feedline[f][28:24],
          $sformatf(
          "%s: feedline %0d settings %p, expected %h", where, f, adc_cfg.feedline[f], m_feedline[f]
          ));
      for (int b = 0; b < 2; b++)
      check(adc_cfg.kernel_len[b][f] == m_kernel_len[b][f], $sformatf(
            "%s: kernel_len[%0d][%0d] %0d, expected %0d",
            where,
            b,
            f,
            adc_cfg.kernel_len[b][f],
            m_kernel_len[b][f]
            ));
    end
    for (int c = 0; c < Channels; c++) begin
      check(adc_cfg.freq[c] == m_freq[c] && adc_cfg.phase[c] == m_phase[c], $sformatf(
            "%s: channel %0d FREQ %h PHASE %h, expected %h %h",
            where,
            c,
            adc_cfg.freq[c],
            adc_cfg.phase[c],
            m_freq[c],
            m_phase[c]
            ));
      for (int b = 0; b < 2; b++)
      check(adc_cfg.out_shift[b][c] == m_out_shift[b][c], $sformatf(
            "%s: out_shift[%0d][%0d] %0d, expected %0d",
            where,
            b,
            c,
            adc_cfg.out_shift[b][c],
            m_out_shift[b][c]
            ));
    end
  endfunction

  function automatic void check_kernel(input expect_t e, input int seen_req, input bit write,
                                       input string where);
    check(seen_req == int'(e.kernel), $sformatf(
          "%s: %0d kernel requests, expected %0d", where, seen_req, int'(e.kernel)));
    if (!e.kernel || seen_req != 1) return;
    check(
        k_req_q.we == e.kernel_we && k_req_q.feedline == e.kernel_feedline &&
              k_req_q.tap == e.kernel_tap && k_req_q.tone == e.kernel_tone,
        $sformatf("%s: kernel request %p", where, k_req_q));
    if (e.kernel_we)
      check(k_req_q.wdata == e.kernel_wdata, $sformatf(
            "%s: kernel write data %h, expected %h", where, k_req_q.wdata, e.kernel_wdata));
    // The response waits for the done pulse.
    check((write ? b_first_cycle : r_first_cycle) > k_done_cycle, $sformatf(
          "%s: response in cycle %0d, kernel done in cycle %0d",
          where,
          write ? b_first_cycle : r_first_cycle,
          k_done_cycle
          ));
  endfunction

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input int max_delay = 3);
    expect_t e;
    logic [1:0] resp;
    int kernel_before = n_kernel_req;
    int clears_before = n_clear_pulses;
    string where = $sformatf("write %h = %h strobe %b", addr, data, strb);
    e = model_write(addr, data, strb);
    b_seen = 1'b0;
    axil_write(addr, data, strb, max_delay, resp);
    if (e.resp == Okay) n_write_ok++;
    else if (e.counted) n_counted++;
    else n_range_refused++;
    if (e.kernel) n_kernel_writes++;
    check(resp == e.resp, $sformatf("%s: response %0d, expected %0d", where, resp, e.resp));
    check_kernel(e, n_kernel_req - kernel_before, 1'b1, where);
    check(n_clear_pulses - clears_before == int'(e.resp == Okay && e.clear != '0), $sformatf(
          "%s: %0d OUT_OF_STEP clear pulses", where, n_clear_pulses - clears_before));
    if (e.resp == Okay && e.clear != '0)
      check(last_clear == e.clear, $sformatf(
            "%s: OUT_OF_STEP clear %b, expected %b", where, last_clear, e.clear));
    check_outputs(where);
  endtask

  task automatic read_reg(input logic [15:0] addr, input int max_delay = 3);
    expect_t e;
    logic [1:0] resp;
    logic [31:0] data;
    int kernel_before = n_kernel_req;
    string where = $sformatf("read %h", addr);
    e = model_read(addr);
    r_seen = 1'b0;
    axil_read(addr, max_delay, data, resp);
    if (e.kernel) n_kernel_reads++;
    if (e.counted) n_counted++;
    check(resp == e.resp, $sformatf("%s: response %0d, expected %0d", where, resp, e.resp));
    if (e.data_known)
      check(data == e.data, $sformatf("%s: data %h, expected %h", where, data, e.data));
    check_kernel(e, n_kernel_req - kernel_before, 1'b0, where);
    check_outputs(where);
  endtask

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic apply_reset(input int low_cycles);
    resets++;
    rst_ni = 1'b0;
    cycles(low_cycles);
    model_reset();
    rst_ni = 1'b1;
  endtask

  function automatic logic [31:0] feedline_word(input int d, input int b, input int align);
    return {3'd0, 5'(align), 5'd0, 11'(b), 1'd0, 7'(d)};
  endfunction

  function automatic logic [15:0] channel_addr(input logic [15:0] base, input int c);
    return base + 16'(4 * c);
  endfunction

  // TESTS
  task automatic test_reset_values();
    $display("test: reset values");
    check_outputs("after reset");
    read_reg(AddrId);
    read_reg(AddrBuild);
    read_reg(AddrFbLatency);
    read_reg(AddrVersion);
    read_reg(AddrOutOfStep);
    read_reg(AddrTimeout);
    read_reg(AddrCntRefused);
    read_reg(AddrKernelSelect);
    for (int f = 0; f < Feedlines; f++) begin
      read_reg(AddrFeedline + 16'(4 * f));
      read_reg(AddrKernelLen + 16'(4 * f));
    end
    for (int c = 0; c < Channels; c++) begin
      read_reg(channel_addr(AddrOutShift, c));
      read_reg(channel_addr(AddrFreq, c));
      read_reg(channel_addr(AddrPhase, c));
    end
  endtask

  task automatic test_access();
    $display("test: access of every register");
    drained = 1'b1;
    swap_pending = 1'b0;
    for (int f = 0; f < Feedlines; f++) begin
      write_reg(AddrFeedline + 16'(4 * f), feedline_word(8 + f, 60 + 7 * f, 3 * f) | 32'hE0F8_0080);
      write_reg(AddrKernelLen + 16'(4 * f), 32'hFFFF_FE00 | 32'(17 * f + 1));
    end
    write_reg(AddrKernelSelect, 32'hFFFF_FFFF);
    for (int c = 0; c < Channels; c++) begin
      write_reg(channel_addr(AddrOutShift, c), 32'hFFFF_FFC0 | 32'(c + 3));
      write_reg(channel_addr(AddrFreq, c), $urandom);
      write_reg(channel_addr(AddrPhase, c), $urandom);
    end
    for (int f = 0; f < Feedlines; f++) begin
      read_reg(AddrFeedline + 16'(4 * f));
      read_reg(AddrKernelLen + 16'(4 * f));
    end
    read_reg(AddrKernelSelect);
    for (int c = 0; c < Channels; c++) begin
      read_reg(channel_addr(AddrOutShift, c));
      read_reg(channel_addr(AddrFreq, c));
      read_reg(channel_addr(AddrPhase, c));
    end

    // The other bank: the first one's values stay where they are
    active_bank = !active_bank;
    for (int f = 0; f < Feedlines; f++) read_reg(AddrKernelLen + 16'(4 * f));
    for (int c = 0; c < Channels; c++) read_reg(channel_addr(AddrOutShift, c));
    write_reg(AddrKernelLen + 16'h4, 32'd256);
    write_reg(channel_addr(AddrOutShift, 5), 32'd47);
    active_bank = !active_bank;
    read_reg(AddrKernelLen + 16'h4);
    read_reg(channel_addr(AddrOutShift, 5));

    // Partial strobes change nothing
    for (int s = 0; s < 15; s++) begin
      write_reg(AddrFeedline, feedline_word(4, 60, 1), 4'(s));
      write_reg(AddrKernelSelect, 32'h0000_1234, 4'(s));
      write_reg(AddrKernelData, $urandom, 4'(s));
      write_reg(channel_addr(AddrFreq, 9), $urandom, 4'(s));
    end

  endtask

  task automatic test_unlisted();
    logic [15:0] unlisted[$] = '{
        16'h022C,
        16'h0240,
        16'h027C,
        16'h0202,
        16'h0226,
        16'h0301,
        16'h0383,
        16'h0480,
        16'h04FC,
        16'h07FC,
        16'h4800,
        16'h7FFC,
        16'h01FC
    };
    $display("test: addresses not listed in the ADC build");
    foreach (unlisted[i]) begin
      write_reg(unlisted[i], $urandom);
      read_reg(unlisted[i]);
    end
    // The last channel of the map and of the parameter window are listed.
    write_reg(AddrMap + 16'h007C, 32'h0000_1234);
    read_reg(AddrMap + 16'h007C);
    write_reg(AddrParam + 16'(64 * 31), $urandom);
    read_reg(AddrCntRefused);
  endtask

  task automatic test_ranges();
    int d_values[$] = '{0, 1, 3, 4, 5, 63, 64, 65, 100, 127};
    $display("test: range refusals");
    drained = 1'b1;
    swap_pending = 1'b0;
    write_reg(AddrTimeout, 32'h00FF_FFFF);

    // D, B and the window length
    foreach (d_values[i]) begin
      int d = d_values[i];
      write_reg(AddrFeedline, feedline_word(d, 60, 0));
      if (d > 0) begin
        write_reg(AddrFeedline + 16'h4, feedline_word(d, (240 + d - 1) / d, 0));
        write_reg(AddrFeedline + 16'h4, feedline_word(d, 240 / d - ((240 % d) == 0 ? 1 : 0), 0));
        write_reg(AddrFeedline + 16'h8, feedline_word(d, 4800 / d, 31));
        write_reg(AddrFeedline + 16'h8, feedline_word(d, 4800 / d + 1, 31));
      end
    end
    write_reg(AddrFeedline + 16'hC, feedline_word(8, 0, 0));
    write_reg(AddrFeedline + 16'hC, feedline_word(4, 2047, 0));
    write_reg(AddrFeedline + 16'hC, feedline_word(4, 1200, 0));
    write_reg(AddrFeedline + 16'hC, feedline_word(4, 1201, 0));
    write_reg(AddrFeedline + 16'hC, feedline_word(64, 75, 0));
    write_reg(AddrFeedline + 16'hC, feedline_word(64, 76, 0));
    write_reg(AddrFeedline + 16'hC, feedline_word(7, 35, 0));  // W 245, ceil(W / 4) 62

    // Kernel length and output shift
    write_reg(AddrKernelLen, 32'd0);
    write_reg(AddrKernelLen, 32'd1);
    write_reg(AddrKernelLen, 32'd256);
    write_reg(AddrKernelLen, 32'd257);
    write_reg(AddrKernelLen, 32'd511);
    write_reg(AddrKernelLen, 32'h0000_0200);  // K field 0
    for (int s = 0; s < 64; s++) write_reg(channel_addr(AddrOutShift, s % Channels), 32'(s));

    // Range refusals come before the state refusals and are not counted.
    drained = 1'b0;
    swap_pending = 1'b1;
    write_reg(AddrFeedline, feedline_word(3, 80, 0));
    write_reg(AddrFeedline, feedline_word(4, 60, 0));
    write_reg(AddrTimeout, 32'd0);
    write_reg(AddrTimeout, 32'd10);
    write_reg(AddrKernelLen + 16'h8, 32'd0);
    write_reg(AddrKernelLen + 16'h8, 32'd2);
    write_reg(channel_addr(AddrOutShift, 3), 32'd48);
    write_reg(channel_addr(AddrOutShift, 3), 32'd40);
    drained = 1'b1;
    swap_pending = 1'b0;
    read_reg(AddrCntRefused);
  endtask

  task automatic test_cross_rule();
    $display("test: TIMEOUT and FEEDLINE cross rule");
    drained = 1'b1;
    swap_pending = 1'b0;
    write_reg(AddrTimeout, 32'h0001_0000);
    for (int f = 0; f < Feedlines; f++)
      write_reg(AddrFeedline + 16'(4 * f), feedline_word(4, 60, 0));

    // Longest window 240 samples: floor 60 + 64
    write_reg(AddrTimeout, 32'd123);
    write_reg(AddrTimeout, 32'd124);
    write_reg(AddrTimeout, 32'd1);
    read_reg(AddrTimeout);

    // A window too long for TIMEOUT
    write_reg(AddrFeedline + 16'h8, feedline_word(8, 31, 0));  // W 248, 62 cycles, needs 126
    write_reg(AddrTimeout, 32'd126);
    write_reg(AddrFeedline + 16'h8, feedline_word(8, 31, 0));
    write_reg(AddrFeedline + 16'h8, feedline_word(8, 32, 0));  // 64 cycles, needs 128
    write_reg(AddrFeedline + 16'h8, feedline_word(7, 35, 0));  // W 245, 62 cycles: ceil
    write_reg(AddrFeedline + 16'h4, feedline_word(9, 27, 0));  // W 243, 61 cycles
    write_reg(AddrTimeout, 32'd125);
    read_reg(AddrTimeout);

    // The floor follows the longest of the four windows.
    write_reg(AddrTimeout, 32'd1264);
    write_reg(AddrFeedline + 16'hC, feedline_word(64, 75, 0));  // W 4800, needs 1264
    write_reg(AddrTimeout, 32'd1263);
    write_reg(AddrTimeout, 32'd1264);
    write_reg(AddrFeedline + 16'h0, feedline_word(16, 300, 0));
    write_reg(AddrFeedline + 16'hC, feedline_word(4, 60, 0));
    write_reg(AddrTimeout, 32'd1263);
    write_reg(AddrFeedline + 16'h0, feedline_word(16, 15, 0));
    write_reg(AddrTimeout, 32'd125);
    write_reg(AddrTimeout, 32'd126);
    write_reg(AddrTimeout, 32'h00FF_FFFF);
    read_reg(AddrTimeout);
  endtask

  task automatic test_state_refusals();
    $display("test: state refusals");
    drained = 1'b0;
    swap_pending = 1'b0;
    write_reg(AddrFeedline + 16'h4, feedline_word(5, 60, 2));
    write_reg(channel_addr(AddrFreq, 3), 32'h1234_5678);
    write_reg(channel_addr(AddrPhase, 31), 32'h8765_4321);
    write_reg(AddrTimeout, 32'd5000);
    read_reg(AddrFeedline + 16'h4);
    read_reg(channel_addr(AddrFreq, 3));
    read_reg(channel_addr(AddrPhase, 31));
    // Shadow registers do not need a drained block.
    write_reg(AddrKernelLen + 16'hC, 32'd100);
    write_reg(channel_addr(AddrOutShift, 30), 32'd20);
    write_reg(AddrKernelSelect, 32'h0000_2345);
    write_reg(AddrKernelData, 32'hAAAA_5555);
    read_reg(AddrKernelData);

    drained = 1'b1;
    swap_pending = 1'b1;
    write_reg(AddrKernelLen + 16'hC, 32'd99);
    write_reg(channel_addr(AddrOutShift, 30), 32'd21);
    write_reg(AddrKernelData, 32'h1111_2222);
    read_reg(AddrKernelLen + 16'hC);
    read_reg(channel_addr(AddrOutShift, 30));
    read_reg(AddrKernelData);
    write_reg(AddrKernelSelect, 32'h0000_1122);
    read_reg(AddrKernelSelect);
    write_reg(AddrFeedline + 16'h4, feedline_word(5, 60, 2));
    write_reg(channel_addr(AddrFreq, 3), 32'h1234_5678);
    read_reg(AddrFeedline + 16'h4);
    read_reg(AddrCntRefused);
    swap_pending = 1'b0;
    read_reg(AddrKernelData);
    read_reg(AddrCntRefused);
    write_reg(AddrCtrl, Clear);
    read_reg(AddrCntRefused);
  endtask

  task automatic test_out_of_step();
    $display("test: OUT_OF_STEP");
    read_reg(AddrOutOfStep);
    pulse_set(4'b0101);
    read_reg(AddrOutOfStep);
    pulse_set(4'b1000);
    read_reg(AddrOutOfStep);

    // Write 1 to clear, 0 leaves a bit alone, whatever the state of the block
    drained = 1'b0;
    swap_pending = 1'b1;
    write_reg(AddrOutOfStep, 32'h0000_0001);
    read_reg(AddrOutOfStep);
    write_reg(AddrOutOfStep, 32'hFFFF_FFF0);
    read_reg(AddrOutOfStep);
    write_reg(AddrOutOfStep, 32'h0000_000F, 4'h3);
    read_reg(AddrOutOfStep);
    write_reg(AddrOutOfStep, 32'h0000_000C);
    read_reg(AddrOutOfStep);
    drained = 1'b1;
    swap_pending = 1'b0;

    // A set in the cycle of the clear wins, and a clear of another bit still takes effect
    pulse_set(4'b1111);
    set_on_clear = 4'b0010;
    write_reg(AddrOutOfStep, 32'h0000_0003);
    check(n_set_wins == 1, $sformatf("%0d sets in the cycle of a clear, expected 1", n_set_wins));
    read_reg(AddrOutOfStep);
    set_on_clear = 4'b1100;
    write_reg(AddrOutOfStep, 32'h0000_0007);
    check(n_set_wins == 2, $sformatf("%0d sets in the cycle of a clear, expected 2", n_set_wins));
    read_reg(AddrOutOfStep);
    write_reg(AddrOutOfStep, 32'h0000_000F);
    read_reg(AddrOutOfStep);
    read_reg(AddrCntRefused);

    // Reset clears the bits.
    pulse_set(4'b0110);
    read_reg(AddrOutOfStep);
  endtask

  task automatic test_kernel();
    $display("test: kernel memory access");
    drained = 1'b1;
    swap_pending = 1'b0;
    for (int n = 0; n < 200; n++) begin
      logic [31:0] select = {18'd0, 2'($urandom), 1'b0, 3'($urandom), 8'($urandom_range(7, 0))};
      if ($urandom_range(7, 0) == 0) active_bank = !active_bank;
      if ($urandom_range(1, 0) == 0)
        write_reg(AddrKernelSelect, select | ($urandom & 32'hFFFF_C800));
      if ($urandom_range(2, 0) == 0) write_reg(AddrKernelData, $urandom);
      else read_reg(AddrKernelData);
    end

    // Every tone of one tap, then each read back: only the selected tone changes
    for (int t = 0; t < Tones; t++) begin
      write_reg(AddrKernelSelect, {18'd0, 2'd2, 1'b0, 3'(t), 8'd200});
      write_reg(AddrKernelData, 32'(t) * 32'h0101_0101 + 32'h8000_0001);
    end
    for (int t = Tones - 1; t >= 0; t--) begin
      write_reg(AddrKernelSelect, {18'd0, 2'd2, 1'b0, 3'(t), 8'd200});
      read_reg(AddrKernelData);
    end
  endtask

  task automatic test_kernel_reset();
    logic [1:0] resp;
    $display("test: reset during a kernel access");
    drained = 1'b1;
    swap_pending = 1'b0;
    write_reg(AddrKernelSelect, 32'h0000_1305);
    k_stall = 1'b1;
    fork
      axil_write(AddrKernelData, 32'hDEAD_BEEF, 4'hF, 0, resp);
      begin
        wait (k_busy);
        cycles(2);
        apply_reset(3);
      end
    join
    k_stall = 1'b0;
    bus_idle();
    cycles(3);
    check(!rsp.b_valid && !rsp.r_valid, "response after reset");
    test_reset_values();
    // The cut write did not reach the memory in the responder, so the word is unchanged.
    write_reg(AddrKernelSelect, 32'h0000_1305);
    read_reg(AddrKernelData);
    write_reg(AddrKernelData, 32'h0123_4567);
    read_reg(AddrKernelData);
  endtask

  task automatic test_random();
    $display("test: random transactions");
    for (int n = 0; n < RandomTransactions; n++) begin
      logic [15:0] addr;
      logic [31:0] data = $urandom;
      logic [3:0] strb = ($urandom_range(15, 0) == 0) ? 4'($urandom) : 4'hF;
      int pick = $urandom_range(99, 0);

      if ($urandom_range(3, 0) == 0) drained = 1'($urandom);
      if ($urandom_range(5, 0) == 0) swap_pending = $urandom_range(3, 0) == 0;
      if (!swap_pending && $urandom_range(9, 0) == 0) active_bank = !active_bank;

      if (pick < 20) begin
        int d = ($urandom_range(3, 0) == 0) ? $urandom_range(127, 0) : $urandom_range(66, 2);
        int w = ($urandom_range(
            1, 0
        ) == 0) ? $urandom_range(
            4900, 200
        ) : (($urandom_range(
            1, 0
        ) == 0) ? 240 : 4800) + $urandom_range(
            8, 0
        ) - 4;
        int b = (d == 0) ? $urandom_range(2047, 0) : w / d + $urandom_range(2, 0) - 1;
        addr = AddrFeedline + 16'(4 * $urandom_range(3, 0));
        data = feedline_word(d, b < 0 ? 0 : b, $urandom_range(31, 0)) | ($urandom & 32'hE0F8_0080);
      end else if (pick < 30) begin
        addr = AddrTimeout;
        unique case ($urandom_range(
            3, 0
        ))
          0: data = $urandom;
          1: data = 32'($urandom_range(2000, 0));
          default: data = 32'(timeout_floor() + $urandom_range(2, 0) - 1);
        endcase
      end else if (pick < 40) begin
        addr = AddrKernelLen + 16'(4 * $urandom_range(3, 0));
        data = ($urandom_range(1, 0) == 0) ? 32'($urandom_range(260, 0)) : $urandom;
      end else if (pick < 50) begin
        addr = AddrKernelSelect;
      end else if (pick < 62) begin
        addr = AddrKernelData;
      end else if (pick < 74) begin
        addr = channel_addr(AddrOutShift, $urandom_range(Channels - 1, 0));
        if ($urandom_range(1, 0) == 0) data = 32'($urandom_range(63, 0));
      end else if (pick < 84) begin
        addr = channel_addr(AddrFreq, $urandom_range(Channels - 1, 0));
      end else if (pick < 94) begin
        addr = channel_addr(AddrPhase, $urandom_range(Channels - 1, 0));
      end else if (pick < 97) begin
        addr = AddrCntRefused;
      end else begin
        addr = ($urandom_range(1, 0) == 0) ? AddrOutOfStep : 16'h0200 + 16'($urandom_range(511, 0));
      end
      if ($urandom_range(19, 0) == 0) pulse_set(4'($urandom));

      if ($urandom_range(9, 0) < 6) write_reg(addr, data, strb);
      else read_reg(addr);
    end
    swap_pending = 1'b0;
    read_reg(AddrCntRefused);
  endtask

  // WATCHDOG
  initial begin
    repeat (1_000_000) @(posedge clk);
    $fatal(1, "tb_zq_regfile_adc: timeout after %0d checks", checks);
  end

  // MAIN
  initial begin
    bus_idle();
    inc = '0;
    drained = 1'b1;
    swap_pending = 1'b0;
    active_bank = 1'b0;
    model_reset();

    #1 rst_ni = 1'b0;
    cycles(4);
    rst_ni = 1'b1;

    test_reset_values();
    test_access();
    test_unlisted();
    test_ranges();
    test_cross_rule();
    test_state_refusals();
    test_out_of_step();
    test_kernel();
    test_kernel_reset();
    test_random();

    $display("tb_zq_regfile_adc: %0d writes accepted, %0d refused by range, %0d counted",
             n_write_ok, n_range_refused, n_counted);
    $display("tb_zq_regfile_adc: %0d kernel writes, %0d kernel reads", n_kernel_writes,
             n_kernel_reads);
    $display("tb_zq_regfile_adc: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_zq_regfile_adc: FAIL");
    $display("tb_zq_regfile_adc: PASS");
    $finish;
  end

endmodule
