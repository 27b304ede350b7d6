// Unit testbench of the register file against a register model written from the specification.
module tb_zq_regfile;

  import zq_pkg::*;

  localparam zq_cfg_t Cfg = ZqCfgIq;
  localparam int Channels = Cfg.channels;
  localparam int Counters = 18;
  localparam int RandomTransactions = 4000;

  // Addresses as listed in the register map
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrBuild = 16'h0004;
  localparam logic [15:0] AddrCtrl = 16'h0008;
  localparam logic [15:0] AddrStatus = 16'h000C;
  localparam logic [15:0] AddrSwap = 16'h0010;
  localparam logic [15:0] AddrRSwap = 16'h0014;
  localparam logic [15:0] AddrRoundStart = 16'h0018;
  localparam logic [15:0] AddrTimeout = 16'h001C;
  localparam logic [15:0] AddrDepth = 16'h0020;
  localparam logic [15:0] AddrMapCounts = 16'h0024;
  localparam logic [15:0] AddrWindow = 16'h0028;
  localparam logic [15:0] AddrFbLatency = 16'h002C;
  localparam logic [15:0] AddrVersion = 16'h0030;
  localparam logic [31:0] VersionValue = 32'h0000_0100;  // release 1.0
  localparam logic [15:0] AddrCounter = 16'h0040;
  localparam logic [15:0] AddrMap = 16'h0400;
  localparam logic [15:0] AddrParam = 16'h4000;
  localparam logic [15:0] AddrStatsCtrl = 16'h0100;
  localparam logic [15:0] AddrStatsStatus = 16'h0104;
  localparam logic [15:0] AddrHistSelect = 16'h0108;
  localparam logic [15:0] AddrHistOffset = 16'h010C;
  localparam logic [15:0] AddrHistShift = 16'h0110;
  localparam logic [15:0] AddrCaptureCtrl = 16'h0114;
  localparam logic [15:0] AddrCaptureStatus = 16'h0118;
  localparam logic [15:0] AddrMomentSelect = 16'h0120;
  localparam logic [15:0] AddrMoment = 16'h0140;
  localparam logic [15:0] AddrHist = 16'h8000;
  localparam logic [15:0] AddrCapture = 16'hC000;

  localparam logic [1:0] Okay = 2'd0;
  localparam logic [1:0] Slverr = 2'd2;
  localparam int CntRefused = 14;
  localparam logic [31:0] MapFields = 32'h8001_FFFF;

  localparam logic [31:0] Enable = 32'h1;
  localparam logic [31:0] Restart = 32'h2;
  localparam logic [31:0] Clear = 32'h4;

  // DUT
  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  zq_axil_req_t req;
  zq_axil_rsp_t rsp;
  logic drained;
  logic swap_pending;
  logic active_bank;
  zq_round_t r_swap;
  zq_round_t base;
  zq_round_t emit_round;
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
  zq_stats_status_t stats_status;
  zq_stat_rd_req_t stats_rd_req;
  zq_stat_rd_rsp_t stats_rd_rsp;

  // The first rising edge comes after reset is asserted.
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  // The IQ build has no OUT_OF_STEP, so its sets are ignored and no clear leaves.
  logic [3:0] out_of_step_clear;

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
      .r_swap_i      (r_swap),
      .base_i        (base),
      .emit_round_i  (emit_round),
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
      .stats_status_i(stats_status),
      .stats_rd_req_o(stats_rd_req),
      .stats_rd_rsp_i(stats_rd_rsp),
      .out_of_step_set_i('1),
      .out_of_step_clear_o(out_of_step_clear)
  );

  // CHECKS
  int errors = 0;
  int checks = 0;
  int n_write_ok = 0;
  int n_write_refused = 0;
  int n_counted = 0;
  int n_enables = 0;
  int n_restarts = 0;
  int n_restart_enables = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // MONITOR
  // Everything here samples the values before the edge.
  longint cycle = 0;
  longint aw_hs_cycle;
  longint ar_hs_cycle;
  longint b_hs_cycle;
  longint r_hs_cycle;
  longint b_first_cycle;
  longint restart_cycle;
  longint swap_cycle;
  longint clear_cycle;
  longint enable_rise_cycle;
  bit b_seen;
  logic enable_at_b;
  int n_restart;
  int n_swap;
  int n_clear;
  int n_fw_write;
  int n_fw_read;
  logic [7:0] fw_channel_seen;
  logic [1:0] fw_state_seen;
  logic [127:0] fw_wdata_seen;
  logic enable_prev = 1'b0;
  int n_clear_moments;
  int n_clear_hist;
  int n_arm;
  int n_stat_rd;
  longint stats_pulse_cycle;
  longint stats_change_cycle;
  logic [63:0] stats_settings_prev;

  // Statistics settings without the start pulses
  function automatic logic [63:0] stats_settings(input zq_stats_ctrl_t c);
    return {
      c.freeze,
      c.hist_channel,
      c.hist_state,
      c.offset_i,
      c.offset_q,
      c.shift_i,
      c.shift_q,
      c.capture_filter,
      c.capture_channel
    };
  endfunction

  always @(posedge clk) begin
    if (rst_ni) begin
      if (req.aw_valid && rsp.aw_ready) aw_hs_cycle = cycle;
      if (req.ar_valid && rsp.ar_ready) ar_hs_cycle = cycle;
      if (rsp.b_valid && req.b_ready) b_hs_cycle = cycle;
      if (rsp.r_valid && req.r_ready) r_hs_cycle = cycle;
      if (rsp.b_valid && !b_seen) begin
        b_seen = 1'b1;
        b_first_cycle = cycle;
        enable_at_b = enable;
      end
      if (restart) begin
        n_restart++;
        restart_cycle = cycle;
      end
      if (swap_req) begin
        n_swap++;
        swap_cycle = cycle;
      end
      // The clear is internal, so its cycle is taken from the counter bank.
      if (dut.u_counters.clear_i) begin
        n_clear++;
        clear_cycle = cycle;
      end
      if (enable && !enable_prev) enable_rise_cycle = cycle;
      if (fw_req && fw_we) begin
        n_fw_write++;
        fw_channel_seen = fw_channel;
        fw_state_seen   = fw_state;
        fw_wdata_seen   = fw_wdata;
      end
      if (fw_req && !fw_we) n_fw_read++;
      if (stats_ctrl.clear_moments) begin
        n_clear_moments++;
        stats_pulse_cycle = cycle;
      end
      if (stats_ctrl.clear_hist) begin
        n_clear_hist++;
        stats_pulse_cycle = cycle;
      end
      if (stats_ctrl.capture_arm) begin
        n_arm++;
        stats_pulse_cycle = cycle;
      end
      if (stats_rd_req.req) n_stat_rd++;
      if (stats_settings(stats_ctrl) != stats_settings_prev) stats_change_cycle = cycle;
    end
    stats_settings_prev = stats_settings(stats_ctrl);
    enable_prev = enable;
    cycle = cycle + 1;
  end

  // Nothing is accepted or answered while in reset.
  always @(posedge clk) begin
    if (!rst_ni) begin
      check(!rsp.aw_ready && !rsp.w_ready && !rsp.ar_ready, "ready while in reset");
      check(!rsp.b_valid && !rsp.r_valid, "response while in reset");
      check(!restart && !swap_req && !fw_req && !enable, "control output while in reset");
    end
    check(out_of_step_clear == '0, "OUT_OF_STEP clear in the IQ build");
  end

  function automatic void clear_events();
    n_restart = 0;
    n_swap = 0;
    n_clear = 0;
    n_fw_write = 0;
    n_fw_read = 0;
    n_clear_moments = 0;
    n_clear_hist = 0;
    n_arm = 0;
    n_stat_rd = 0;
    stats_pulse_cycle = -1;
    stats_change_cycle = -1;
    b_seen = 1'b0;
  endfunction

  // STATISTICS UNIT MODEL
  // Memory contents are fixed patterns of the address. The answer comes after a random delay and
  // the data is random whenever it is not due.
  bit st_clearing_moments = 1'b0;
  bit st_clearing_hist = 1'b0;
  bit st_running = 1'b0;
  logic [10:0] st_count = '0;

  always_comb begin
    stats_status.clearing_moments = st_clearing_moments;
    stats_status.clearing_hist = st_clearing_hist;
    stats_status.capture_running = st_running;
    stats_status.capture_count = st_count;
  end

  function automatic logic [31:0] pattern_word(input int kind, input int addr, input int word);
    logic [31:0] seed;
    seed = 32'(kind * 7919 + addr * 131 + word) * 32'h9E37_79B9 + 32'h0BAD_5EED;
    return seed ^ (seed >> 13);
  endfunction

  function automatic zq_moment_entry_t moment_pattern(input int entry);
    zq_moment_entry_t m;
    logic [31:0] high;
    for (int f = 0; f < 6; f++) begin
      high = pattern_word(0, entry, 2 * f + 1);
      m[f] = {high[15:0], pattern_word(0, entry, 2 * f)};
    end
    return m;
  endfunction

  function automatic zq_capture_t capture_pattern(input int index);
    return zq_capture_t'({
      pattern_word(2, index, 3),
      pattern_word(2, index, 2),
      pattern_word(2, index, 1),
      pattern_word(2, index, 0)
    });
  endfunction

  zq_stat_rd_req_t st_rd_q;
  int st_rd_wait;
  bit st_rd_busy = 1'b0;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      st_rd_busy <= 1'b0;
      stats_rd_rsp.done <= 1'b0;
    end else begin
      stats_rd_rsp <= zq_stat_rd_rsp_t'({
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      });
      stats_rd_rsp.done <= 1'b0;
      if (stats_rd_req.req) begin
        check(!st_rd_busy, "statistics read while one is outstanding");
        st_rd_q <= stats_rd_req;
        st_rd_busy <= 1'b1;
        st_rd_wait <= $urandom_range(6, 0);
      end else if (st_rd_busy) begin
        if (st_rd_wait == 0) begin
          st_rd_busy <= 1'b0;
          stats_rd_rsp.done <= 1'b1;
          unique case (st_rd_q.target)
            ZqStatRdMoment: stats_rd_rsp.moment <= moment_pattern(int'(st_rd_q.addr));
            ZqStatRdHist: stats_rd_rsp.bin <= pattern_word(1, int'(st_rd_q.addr), 0);
            default: stats_rd_rsp.capture <= capture_pattern(int'(st_rd_q.addr));
          endcase
        end else begin
          st_rd_wait <= st_rd_wait - 1;
        end
      end
    end
  end

  // SHADOW BANK MODEL
  // Unwritten entries hold a fixed pattern, and the read data is random whenever it is not due.
  logic [127:0] bank_mem[int];
  logic [128:0] rd_stage1 = '0;
  logic [128:0] rd_stage2 = '0;

  function automatic logic [127:0] unwritten(input int key);
    logic [31:0] seed;
    seed = 32'(key) * 32'h9E37_79B9 + 32'h1234_5678;
    return {seed ^ 32'hA5A5_0F0F, ~seed, seed + 32'd7, seed};
  endfunction

  function automatic logic [127:0] bank_read(input int key);
    if (bank_mem.exists(key)) return bank_mem[key];
    return unwritten(key);
  endfunction

  always @(posedge clk) begin
    rd_stage1 <= {rst_ni && fw_req && !fw_we, bank_read(int'({fw_channel, fw_state}))};
    rd_stage2 <= rd_stage1;
    if (rst_ni && fw_req && fw_we) bank_mem[int'({fw_channel, fw_state})] = fw_wdata;
  end

  always @(negedge clk) begin
    fw_rdata <= rd_stage2[128] ? rd_stage2[127:0] : {$urandom, $urandom, $urandom, $urandom};
  end

  // EPOCH MODEL
  bit swap_hold = 1'b1;  // a request stays pending until the test completes it
  bit complete_req = 1'b0;
  zq_round_t next_r_swap = '0;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_pending <= 1'b0;
      active_bank  <= 1'b0;
      r_swap       <= '0;
    end else if (restart) begin
      if (swap_pending) active_bank <= !active_bank;
      swap_pending <= 1'b0;
    end else if (swap_req) begin
      check(!swap_pending, "swap request while pending");
      r_swap <= next_r_swap;
      if (swap_hold) swap_pending <= 1'b1;
      else active_bank <= !active_bank;
    end else if (complete_req && swap_pending) begin
      swap_pending <= 1'b0;
      active_bank  <= !active_bank;
    end
  end

  // REGISTER MODEL
  bit m_enable;
  logic [15:0] m_round_start;
  logic [23:0] m_timeout;
  logic [4:0] m_depth;
  logic [31:0] m_map[Channels];
  logic [31:0] m_staging[3];
  logic [127:0] m_shadow[int];
  logic [31:0] m_cnt[Counters];  // increments from counter_inc_i, cleared with the counters
  logic [31:0] m_refused;  // refusals counted by the register file itself
  bit m_freeze;
  logic [31:0] m_hist_select;
  logic [31:0] m_hist_offset;
  logic [31:0] m_hist_shift;
  logic [31:0] m_capture_ctrl;
  logic [31:0] m_moment_select;
  zq_moment_entry_t m_snapshot;

  typedef struct {
    logic [1:0]   resp;
    logic [31:0]  data;
    bit           counted;
    bit           restart;
    bit           swap;
    bit           clear;
    bit           fw_write;
    bit           fw_read;
    logic [7:0]   fw_channel;
    logic [1:0]   fw_state;
    logic [127:0] fw_wdata;
    bit           stat_rd;
    bit           clear_moments;
    bit           clear_hist;
    bit           arm;
  } expect_t;

  typedef enum {
    KindUnlisted,
    KindRegister,
    KindCounter,
    KindMap,
    KindParam,
    KindStats
  } kind_e;

  function automatic kind_e classify(input logic [15:0] addr);
    int a = int'(addr);
    if (a % 4 != 0) return KindUnlisted;
    if (a <= int'(AddrVersion)) return KindRegister;
    if (a >= int'(AddrCounter) && a < int'(AddrCounter) + 4 * Counters) return KindCounter;
    if (a >= int'(AddrMap) && a < int'(AddrMap) + 4 * Channels) return KindMap;
    if (a >= int'(AddrParam) && a < int'(AddrParam) + 64 * Channels) return KindParam;
    if (a >= int'(AddrHist)) return KindStats;
    if (a >= int'(AddrMoment) && a < int'(AddrMoment) + 4 * 12) return KindStats;
    if (addr inside {AddrStatsCtrl, AddrStatsStatus, AddrHistSelect, AddrHistOffset, AddrHistShift,
                     AddrCaptureCtrl, AddrCaptureStatus, AddrMomentSelect})
      return KindStats;
    return KindUnlisted;
  endfunction

  function automatic void model_reset();
    m_enable = 1'b0;
    m_round_start = '0;
    m_timeout = 24'h01_0000;
    m_depth = 5'd16;
    foreach (m_map[c]) m_map[c] = '0;
    foreach (m_staging[w]) m_staging[w] = '0;
    foreach (m_cnt[i]) m_cnt[i] = '0;
    m_refused = '0;
    m_freeze = 1'b0;
    m_hist_select = '0;
    m_hist_offset = '0;
    m_hist_shift = '0;
    m_capture_ctrl = '0;
    m_moment_select = '0;
    m_snapshot = '0;
  endfunction

  // Statistics registers: the state refusals, counted, after the address and value checks
  function automatic expect_t stats_write(input logic [15:0] addr, input logic [31:0] data);
    expect_t e;
    e = '{resp: Slverr, data: '0, fw_channel: '0, fw_state: '0, fw_wdata: '0, default: 1'b0};
    if (!(addr inside {AddrStatsCtrl, AddrHistSelect, AddrHistOffset, AddrHistShift,
                       AddrCaptureCtrl, AddrMomentSelect}))
      return e;
    if (addr == AddrMomentSelect && data[9:8] == 2'd3) return e;
    if ((addr == AddrStatsCtrl && ((data[1] && st_clearing_moments) ||
                                   (data[2] && st_clearing_hist))) ||
        (addr inside {AddrHistSelect, AddrHistOffset, AddrHistShift} && !m_freeze) ||
        (addr == AddrMomentSelect && (!m_freeze || st_clearing_moments))) begin
      e.counted = 1'b1;
      m_refused++;
      return e;
    end
    e.resp = Okay;
    unique case (addr)
      AddrStatsCtrl: begin
        m_freeze = data[0];
        e.clear_moments = data[1];
        e.clear_hist = data[2];
      end
      AddrHistSelect: m_hist_select = data & 32'h0000_03FF;
      AddrHistOffset: m_hist_offset = data;
      AddrHistShift:  m_hist_shift = data & 32'h0000_0F0F;
      AddrCaptureCtrl: begin
        m_capture_ctrl = data & 32'h0000_FF02;
        e.arm = data[0];
      end
      default: begin
        m_moment_select = data & 32'h0000_03FF;
        m_snapshot = moment_pattern(3 * int'(data[7:0]) + int'(data[9:8]));
        e.stat_rd = 1'b1;
      end
    endcase
    return e;
  endfunction

  function automatic expect_t stats_read(input logic [15:0] addr);
    expect_t e;
    zq_capture_t record;
    int index;
    logic [47:0] field;
    bit signed_field;
    e = '{resp: Okay, data: '0, fw_channel: '0, fw_state: '0, fw_wdata: '0, default: 1'b0};
    if (addr >= AddrCapture) begin
      if (st_running) begin
        e.resp = Slverr;
        e.counted = 1'b1;
        m_refused++;
        return e;
      end
      e.stat_rd = 1'b1;
      record = capture_pattern(int'(addr[13:4]));
      unique case (addr[3:2])
        2'd0: e.data = {record.q, record.i};
        2'd1:
        e.data = {
          record.erasure,
          record.leak,
          record.hard,
          record.status,
          record.prepared,
          record.round,
          record.channel
        };
        2'd2: e.data = {23'd0, record.bank, record.llr};
        default: e.data = record.timestamp;
      endcase
    end else if (addr >= AddrHist) begin
      if (!m_freeze || st_clearing_hist) begin
        e.resp = Slverr;
        e.counted = 1'b1;
        m_refused++;
        return e;
      end
      e.stat_rd = 1'b1;
      e.data = pattern_word(1, int'(addr[13:2]), 0);
    end else if (addr >= AddrMoment) begin
      index = (int'(addr) - int'(AddrMoment)) / 4;
      field = m_snapshot[index/2];
      signed_field = (index / 2) inside {1, 2, 5};
      e.data = (index % 2 == 0) ? field[31:0] : {{16{signed_field && field[47]}}, field[47:32]};
    end else begin
      unique case (addr)
        AddrStatsCtrl: e.data = {31'd0, m_freeze};
        AddrStatsStatus: e.data = {29'd0, m_freeze, st_clearing_hist, st_clearing_moments};
        AddrHistSelect: e.data = m_hist_select;
        AddrHistOffset: e.data = m_hist_offset;
        AddrHistShift: e.data = m_hist_shift;
        AddrCaptureCtrl: e.data = m_capture_ctrl;
        AddrCaptureStatus: e.data = {15'd0, st_running, 5'd0, st_count};
        default: e.data = m_moment_select;
      endcase
    end
    return e;
  endfunction

  function automatic int role_count(input bit role);
    int n = 0;
    foreach (m_map[c]) if (m_map[c][31] && m_map[c][16] == role) n++;
    return n;
  endfunction

  function automatic bit indices_dense();
    int n[2];
    bit seen[2][256];
    n[0] = role_count(1'b0);
    n[1] = role_count(1'b1);
    foreach (m_map[c]) if (m_map[c][31]) seen[m_map[c][16]][m_map[c][15:8]] = 1'b1;
    if (n[0] == 0) return 1'b0;
    for (int r = 0; r < 2; r++) for (int i = 0; i < n[r]; i++) if (!seen[r][i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit index_taken(input int channel, input logic [31:0] entry);
    if (!entry[31]) return 1'b0;
    foreach (m_map[c]) begin
      if (c != channel && m_map[c][31] && m_map[c][16] == entry[16] &&
          m_map[c][15:8] == entry[15:8])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [127:0] shadow_read(input int key);
    if (m_shadow.exists(key)) return m_shadow[key];
    return unwritten(key);
  endfunction

  function automatic logic [31:0] counter_value(input int i);
    return (i == CntRefused) ? m_cnt[i] + m_refused : m_cnt[i];
  endfunction

  function automatic expect_t model_write(input logic [15:0] addr, input logic [31:0] data,
                                          input logic [3:0] strb);
    expect_t e;
    kind_e kind = classify(addr);
    int channel = (int'(addr) - int'(AddrMap)) / 4;
    int pchannel = (int'(addr) - int'(AddrParam)) / 64;
    int pstate = ((int'(addr) - int'(AddrParam)) / 16) % 4;
    int pword = ((int'(addr) - int'(AddrParam)) / 4) % 4;
    bit is_static;
    bit refuse;
    e = '{resp: Slverr, data: '0, fw_channel: '0, fw_state: '0, fw_wdata: '0, default: 1'b0};

    // Address, strobe and access
    if (kind == KindUnlisted || strb != 4'hF || kind == KindCounter) return e;
    if (kind == KindStats) return stats_write(addr, data);
    if (kind == KindRegister && !(addr inside {AddrCtrl, AddrSwap, AddrRoundStart, AddrTimeout,
                                               AddrDepth}))
      return e;

    // Values that need only the written word, checked before the counted refusals
    if (kind == KindParam && pstate == 3) return e;
    if (addr == AddrTimeout && data[23:0] == 0) return e;
    if (addr == AddrDepth && (data[4:0] < 1 || data[4:0] > 16)) return e;

    // Counted refusals
    is_static = kind == KindMap || addr inside {AddrRoundStart, AddrTimeout, AddrDepth};
    if ((is_static && !drained) || (kind == KindParam && swap_pending) ||
        (addr == AddrSwap && data[0] && swap_pending)) begin
      e.counted = 1'b1;
      m_refused++;
      return e;
    end

    // Values that depend on the block
    refuse = 1'b0;
    if (kind == KindMap) refuse = index_taken(channel, data);
    else if (addr == AddrCtrl) refuse = (data[0] && !indices_dense()) || (data[1] && !drained);
    if (refuse) return e;

    // Accepted
    e.resp = Okay;
    if (kind == KindMap) begin
      m_map[channel] = data & MapFields;
    end else if (kind == KindParam) begin
      if (pword < 3) begin
        m_staging[pword] = data;
      end else begin
        e.fw_write = 1'b1;
        e.fw_channel = 8'(pchannel);
        e.fw_state = 2'(pstate);
        e.fw_wdata = {data, m_staging[2], m_staging[1], m_staging[0]};
        m_shadow[pchannel*4+pstate] = e.fw_wdata;
      end
    end else begin
      unique case (addr)
        AddrCtrl: begin
          m_enable  = data[0];
          e.restart = data[1];
          e.clear   = data[2];
          if (data[2]) begin
            foreach (m_cnt[i]) m_cnt[i] = '0;
            m_refused = '0;
          end
        end
        AddrSwap: e.swap = data[0];
        AddrRoundStart: m_round_start = data[15:0];
        AddrTimeout: m_timeout = data[23:0];
        AddrDepth: m_depth = data[4:0];
        default: ;
      endcase
    end
    return e;
  endfunction

  function automatic expect_t model_read(input logic [15:0] addr);
    expect_t e;
    kind_e kind = classify(addr);
    int pchannel = (int'(addr) - int'(AddrParam)) / 64;
    int pstate = ((int'(addr) - int'(AddrParam)) / 16) % 4;
    int pword = ((int'(addr) - int'(AddrParam)) / 4) % 4;
    logic [127:0] entry;
    e = '{resp: Okay, data: '0, fw_channel: '0, fw_state: '0, fw_wdata: '0, default: 1'b0};
    unique case (kind)
      KindUnlisted: e.resp = Slverr;
      KindStats: e = stats_read(addr);
      KindCounter: e.data = counter_value((int'(addr) - int'(AddrCounter)) / 4);
      KindMap: e.data = m_map[(int'(addr)-int'(AddrMap))/4];
      KindParam: begin
        if (pstate == 3) begin
          e.resp = Slverr;
        end else if (swap_pending) begin
          e.resp = Slverr;
          e.counted = 1'b1;
          m_refused++;
        end else begin
          e.fw_read = 1'b1;
          entry = shadow_read(pchannel * 4 + pstate);
          e.data = entry[pword*32+:32];
        end
      end
      default: begin
        unique case (addr)
          AddrId: e.data = 32'h5A51_5244;
          AddrBuild: e.data = {16'(Channels), 8'(Cfg.lanes), 8'd0};
          AddrCtrl: e.data = {31'd0, m_enable};
          AddrStatus: e.data = {28'd0, active_bank, swap_pending, drained, m_enable};
          AddrSwap: e.data = {31'd0, swap_pending};
          AddrRSwap: e.data = {16'd0, r_swap};
          AddrRoundStart: e.data = {16'd0, m_round_start};
          AddrTimeout: e.data = {8'd0, m_timeout};
          AddrDepth: e.data = {27'd0, m_depth};
          AddrMapCounts: e.data = {7'd0, 9'(role_count(1'b1)), 7'd0, 9'(role_count(1'b0))};
          AddrWindow: e.data = {emit_round, base};
          AddrFbLatency: e.data = 32'(ZqFbLatency);
          AddrVersion: e.data = VersionValue;
          default: e.resp = Slverr;
        endcase
      end
    endcase
    return e;
  endfunction

  `include "tb_zq_regfile_axil.svh"

  // CHECKED TRANSACTIONS
  function automatic void check_outputs(input string where);
    check(enable == m_enable, $sformatf("%s: enable_o %0b, expected %0b", where, enable, m_enable));
    check(round_start == m_round_start, $sformatf("%s: round_start_o %h", where, round_start));
    check(timeout == m_timeout, $sformatf("%s: timeout_o %h", where, timeout));
    check(depth == m_depth, $sformatf("%s: depth_o %0d", where, depth));
    check(check_count == 9'(role_count(1'b0)), $sformatf(
          "%s: check_count_o %0d, expected %0d", where, check_count, role_count(1'b0)));
    check(data_count == 9'(role_count(1'b1)), $sformatf(
          "%s: data_count_o %0d, expected %0d", where, data_count, role_count(1'b1)));
    check(
        stats_ctrl.freeze == m_freeze && {stats_ctrl.hist_state, stats_ctrl.hist_channel} ==
              m_hist_select[9:0] && {stats_ctrl.offset_q, stats_ctrl.offset_i} == m_hist_offset &&
              {stats_ctrl.shift_q, stats_ctrl.shift_i} == {m_hist_shift[11:8], m_hist_shift[3:0]} &&
              {stats_ctrl.capture_channel, stats_ctrl.capture_filter} ==
              {m_capture_ctrl[15:8], m_capture_ctrl[1]},
        $sformatf("%s: statistics settings %p", where, stats_ctrl));
    foreach (m_map[c]) begin
      if (32'(map[c]) != m_map[c]) begin
        check(1'b0, $sformatf("%s: map_o[%0d] %h, expected %h", where, c, map[c], m_map[c]));
        break;
      end
    end
  endfunction

  function automatic void check_events(input expect_t e, input bit write, input string where);
    check(n_restart == int'(e.restart), $sformatf("%s: %0d restart pulses", where, n_restart));
    check(n_swap == int'(e.swap), $sformatf("%s: %0d swap pulses", where, n_swap));
    check(n_clear == int'(e.clear), $sformatf("%s: %0d counter clears", where, n_clear));
    check(n_fw_write == int'(e.fw_write), $sformatf("%s: %0d window writes", where, n_fw_write));
    check(n_fw_read == int'(e.fw_read), $sformatf("%s: %0d window reads", where, n_fw_read));
    check(n_stat_rd == int'(e.stat_rd), $sformatf("%s: %0d statistics reads", where, n_stat_rd));
    check(
        n_clear_moments == int'(e.clear_moments) && n_clear_hist == int'(e.clear_hist) &&
              n_arm == int'(e.arm),
        $sformatf(
        "%s: %0d moment clears, %0d histogram clears, %0d arms",
        where,
        n_clear_moments,
        n_clear_hist,
        n_arm
        ));
    if (e.fw_write) begin
      check(fw_channel_seen == e.fw_channel && fw_state_seen == e.fw_state, $sformatf(
            "%s: window write to channel %0d state %0d", where, fw_channel_seen, fw_state_seen));
      check(fw_wdata_seen == e.fw_wdata, $sformatf(
            "%s: window write data %h, expected %h", where, fw_wdata_seen, e.fw_wdata));
    end
    if (write) begin
      // Effects land between the acceptance and the response.
      if (e.restart)
        check(restart_cycle >= aw_hs_cycle && restart_cycle < b_first_cycle, $sformatf(
              "%s: restart outside the transaction", where));
      if (e.swap)
        check(swap_cycle >= aw_hs_cycle && swap_cycle < b_first_cycle, $sformatf(
              "%s: swap request outside the transaction", where));
      if (e.clear)
        check(clear_cycle >= aw_hs_cycle && clear_cycle < b_hs_cycle, $sformatf(
              "%s: clear outside the transaction", where));
      check(enable_at_b == m_enable, $sformatf(
            "%s: enable_o %0b when the response was raised", where, enable_at_b));
      if (e.restart && m_enable)
        check(enable_rise_cycle > restart_cycle, $sformatf("%s: enable before restart", where));
      // Statistics settings change in the first cycle of the response.
      if (e.clear_moments || e.clear_hist || e.arm)
        check(stats_pulse_cycle == b_first_cycle, $sformatf(
              "%s: clear or arm at cycle %0d, response raised at %0d",
              where,
              stats_pulse_cycle,
              b_first_cycle
              ));
      if (stats_change_cycle >= 0)
        check(stats_change_cycle == b_first_cycle, $sformatf(
              "%s: statistics settings changed at cycle %0d, response raised at %0d",
              where,
              stats_change_cycle,
              b_first_cycle
              ));
    end
  endfunction

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input int max_delay = 3);
    expect_t e;
    logic [1:0] resp;
    string where = $sformatf("write %h = %h strobe %b", addr, data, strb);
    e = model_write(addr, data, strb);
    clear_events();
    axil_write(addr, data, strb, max_delay, resp);
    if (addr == AddrCtrl && e.resp == Okay) begin
      if (data[0] && data[1]) n_restart_enables++;
      else if (data[0]) n_enables++;
      else if (data[1]) n_restarts++;
    end
    if (e.resp == Okay) n_write_ok++;
    else n_write_refused++;
    if (e.counted) n_counted++;
    check(resp == e.resp, $sformatf("%s: response %0d, expected %0d", where, resp, e.resp));
    check_events(e, 1'b1, where);
    check_outputs(where);
  endtask

  task automatic read_reg(input logic [15:0] addr, input int max_delay = 3);
    expect_t e;
    logic [1:0] resp;
    logic [31:0] data;
    string where = $sformatf("read %h", addr);
    e = model_read(addr);
    clear_events();
    axil_read(addr, max_delay, data, resp);
    check(resp == e.resp, $sformatf("%s: response %0d, expected %0d", where, resp, e.resp));
    check(data == e.data, $sformatf("%s: data %h, expected %h", where, data, e.data));
    check_events(e, 1'b0, where);
    check_outputs(where);
  endtask

  task automatic read_all_counters();
    for (int i = 0; i < Counters; i++) read_reg(AddrCounter + 16'(4 * i));
  endtask

  // STIMULUS HELPERS
  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic complete_swap();
    complete_req = 1'b1;
    cycles(1);
    complete_req = 1'b0;
    cycles(1);
  endtask

  // Increments between transactions, added to the model at the edge that takes them
  task automatic idle_increments(input int n);
    for (int t = 0; t < n; t++) begin
      foreach (inc[i]) begin
        inc[i] = ($urandom_range(3, 0) == 0) ? 16'($urandom) : 16'(0);
        if (i == CntRefused) inc[i] = '0;
      end
      @(posedge clk);
      foreach (inc[i]) m_cnt[i] += 32'(inc[i]);
      @(negedge clk);
    end
    inc = '0;
  endtask

  task automatic apply_reset(input int low_cycles);
    resets++;
    rst_ni = 1'b0;
    cycles(low_cycles);
    model_reset();
    bank_mem.delete();
    m_shadow.delete();
    rst_ni = 1'b1;
  endtask

  function automatic logic [31:0] map_entry(input bit en, input bit role, input int index,
                                            input int qubit);
    return {en, 14'd0, role, 8'(index), 8'(qubit)};
  endfunction

  task automatic clear_map();
    drained = 1'b1;
    for (int c = 0; c < Channels; c++) begin
      if (m_map[c] != 0) write_reg(AddrMap + 16'(4 * c), 32'd0, 4'hF, 0);
    end
  endtask

  // A dense map on the low channels, so that random enables can succeed
  task automatic dense_map();
    int checks_wanted = $urandom_range(4, 1);
    int data_wanted = $urandom_range(3, 0);
    clear_map();
    for (int i = 0; i < checks_wanted; i++) write_reg(AddrMap + 16'(4 * i), map_entry(1, 0, i, i));
    for (int i = 0; i < data_wanted; i++)
      write_reg(AddrMap + 16'(4 * (8 + i)), map_entry(1, 1, data_wanted - 1 - i, 8 + i));
  endtask

  function automatic logic [15:0] param_addr(input int channel, input int state, input int word);
    return AddrParam + 16'(64 * channel + 16 * state + 4 * word);
  endfunction

  // TESTS
  task automatic test_reset_values();
    $display("test: reset values");
    foreach (map[c]) check(map[c] == '0, "map entry not cleared by reset");
    for (int a = 0; a <= int'(AddrVersion); a += 4) read_reg(16'(a));
    read_all_counters();
    for (int a = int'(AddrStatsCtrl); a <= int'(AddrMomentSelect); a += 4) read_reg(16'(a));
    for (int i = 0; i < 12; i++) read_reg(AddrMoment + 16'(4 * i));
  endtask

  task automatic test_refusals();
    logic [15:0] unlisted[$] = '{
        16'h0034,
        16'h003C,
        16'h0088,
        16'h00FC,
        16'h011C,
        16'h0124,
        16'h013C,
        16'h0170,
        16'h017C,
        16'h0200,
        16'h0228,
        16'h03FC,
        16'h0800,
        16'h3FFC,
        16'h7FFC,
        16'h0001,
        16'h0002,
        16'h0403,
        16'h4001,
        16'h0102,
        16'h8001,
        16'hC003
    };
    logic [15:0] read_only[$] = '{
        AddrId,
        AddrBuild,
        AddrStatus,
        AddrRSwap,
        AddrMapCounts,
        AddrWindow,
        AddrFbLatency,
        AddrVersion,
        AddrCounter,
        AddrCounter + 16'h3C,
        AddrCounter + 16'h40,
        AddrCounter + 16'h44,
        AddrStatsStatus,
        AddrCaptureStatus,
        AddrMoment,
        AddrMoment + 16'h2C,
        AddrHist,
        AddrHist + 16'h3FFC,
        AddrCapture,
        AddrCapture + 16'h3FFC
    };
    logic [15:0] statics[$] = '{AddrRoundStart, AddrTimeout, AddrDepth, AddrMap, AddrMap + 16'h3FC};
    $display("test: refusals");
    drained = 1'b1;

    foreach (unlisted[i]) begin
      write_reg(unlisted[i], $urandom);
      read_reg(unlisted[i]);
    end
    foreach (read_only[i]) write_reg(read_only[i], $urandom);

    // Partial strobes on writable registers
    for (int s = 0; s < 15; s++) begin
      write_reg(AddrRoundStart, $urandom, 4'(s));
      write_reg(AddrCtrl, Clear, 4'(s));
      write_reg(AddrMap + 16'h10, map_entry(1, 0, 0, 5), 4'(s));
      write_reg(param_addr(3, 1, 3), $urandom, 4'(s));
    end

    // Static registers while running
    drained = 1'b0;
    foreach (statics[i]) write_reg(statics[i], 32'h8000_0001);
    write_reg(AddrTimeout, 32'd0);
    write_reg(AddrDepth, 32'd40);
    foreach (statics[i]) read_reg(statics[i]);
    read_reg(AddrCounter + 16'(4 * CntRefused));
    drained = 1'b1;

    // Values
    write_reg(AddrTimeout, 32'd0);
    write_reg(AddrTimeout, 32'hFF00_0000);
    write_reg(AddrTimeout, 32'd1);
    write_reg(AddrTimeout, 32'hFF_FFFF);
    for (int d = 0; d < 32; d++) write_reg(AddrDepth, 32'(d));
    write_reg(AddrDepth, 32'hFFFF_FFF0);
    write_reg(AddrRoundStart, 32'hDEAD_BEEF);
    read_reg(AddrRoundStart);
    read_reg(AddrTimeout);
    read_reg(AddrDepth);

    // State 3 of the parameter window
    for (int w = 0; w < 4; w++) begin
      write_reg(param_addr(7, 3, w), $urandom);
      read_reg(param_addr(7, 3, w));
    end

    // Restart needs a drained block
    drained = 1'b0;
    write_reg(AddrCtrl, Restart);
    write_reg(AddrCtrl, Restart | Clear);
    drained = 1'b1;
    write_reg(AddrCtrl, Restart);
    read_reg(AddrCounter + 16'(4 * CntRefused));
  endtask

  task automatic test_dense();
    $display("test: dense index check on enable");
    clear_map();
    write_reg(AddrCtrl, Enable);
    write_reg(AddrCtrl, Enable | Restart);

    // One check channel at index 1 only
    write_reg(AddrMap + 16'(4 * 9), map_entry(1, 0, 1, 9));
    write_reg(AddrCtrl, Enable);
    write_reg(AddrMap + 16'(4 * 200), map_entry(1, 0, 0, 1));
    write_reg(AddrCtrl, Enable);
    check(enable, "enable refused with check indices 0 and 1");
    drained = 1'b0;
    write_reg(AddrMap + 16'(4 * 12), map_entry(1, 0, 2, 3));
    write_reg(AddrCtrl, 32'd0);
    drained = 1'b1;

    // A gap in the check indices
    write_reg(AddrMap + 16'(4 * 12), map_entry(1, 0, 3, 3));
    write_reg(AddrCtrl, Enable);
    write_reg(AddrMap + 16'(4 * 13), map_entry(1, 0, 2, 3));
    write_reg(AddrCtrl, Enable);
    write_reg(AddrCtrl, 32'd0);

    // Data indices, including a disabled channel holding a stray index
    write_reg(AddrMap + 16'(4 * 40), map_entry(1, 1, 1, 40));
    write_reg(AddrCtrl, Enable);
    write_reg(AddrMap + 16'(4 * 41), map_entry(0, 1, 7, 41));
    write_reg(AddrMap + 16'(4 * 42), map_entry(1, 1, 0, 42));
    write_reg(AddrCtrl, Enable | Clear);
    write_reg(AddrCtrl, 32'd0);

    // Data channels alone
    clear_map();
    write_reg(AddrMap + 16'(4 * 5), map_entry(1, 1, 0, 5));
    write_reg(AddrCtrl, Enable);

    // Restart with enable, and enable with every channel mapped
    write_reg(AddrMap + 16'(4 * 6), map_entry(1, 0, 0, 6));
    write_reg(AddrCtrl, Enable | Restart);
    write_reg(AddrCtrl, 32'd0);
    clear_map();
    for (int c = 0; c < Channels; c++)
      write_reg(AddrMap + 16'(4 * c), map_entry(1, 1'(c % 2), c / 2, c), 4'hF, 0);
    write_reg(AddrCtrl, Enable);
    read_reg(AddrMapCounts);
    write_reg(AddrCtrl, 32'd0);
    clear_map();
    for (int c = 0; c < Channels; c++)
      write_reg(AddrMap + 16'(4 * c), map_entry(1, 0, 255 - c, c), 4'hF, 0);
    write_reg(AddrCtrl, Enable);
    read_reg(AddrMapCounts);
    write_reg(AddrCtrl, 32'd0);
    write_reg(AddrMap + 16'(4 * 255), map_entry(0, 0, 0, 0));
    write_reg(AddrCtrl, Enable);
    clear_map();
  endtask

  task automatic test_collisions();
    $display("test: map index collisions");
    clear_map();
    write_reg(AddrMap + 16'(4 * 1), map_entry(1, 0, 4, 1));
    write_reg(AddrMap + 16'(4 * 2), map_entry(1, 0, 4, 2));
    write_reg(AddrMap + 16'(4 * 2), map_entry(1, 1, 4, 2));
    write_reg(AddrMap + 16'(4 * 3), map_entry(0, 0, 4, 3));
    write_reg(AddrMap + 16'(4 * 1), map_entry(1, 0, 4, 77));
    write_reg(AddrMap + 16'(4 * 1), map_entry(1, 1, 4, 1));
    write_reg(AddrMap + 16'(4 * 1), map_entry(1, 0, 5, 1));
    write_reg(AddrMap + 16'(4 * 3), map_entry(1, 0, 4, 3));
    write_reg(AddrMap + 16'(4 * 3), map_entry(1, 0, 5, 3));
    write_reg(AddrMap + 16'(4 * 1), map_entry(0, 0, 5, 1));
    write_reg(AddrMap + 16'(4 * 3), map_entry(1, 0, 5, 3));
    write_reg(AddrMap + 16'(4 * 2), map_entry(1, 0, 5, 2));
    write_reg(AddrMap + 16'(4 * 255), map_entry(1, 1, 4, 9));
    write_reg(AddrMap + 16'(4 * 255), 32'hFFFF_FFFF);
    for (int c = 0; c < 6; c++) read_reg(AddrMap + 16'(4 * c));
    read_reg(AddrMap + 16'(4 * 255));
    read_reg(AddrMapCounts);
    clear_map();
  endtask

  task automatic test_counters();
    logic [1:0] resp;
    logic [31:0] data;
    longint first;
    $display("test: counters");
    idle_increments(50);
    read_all_counters();

    // Wrap
    inc = '0;
    for (int i = 0; i < Counters; i++) if (i != CntRefused) inc[i] = 16'hFFFF - 16'(i);
    repeat (65_540) begin
      @(posedge clk);
      foreach (inc[i]) m_cnt[i] += 32'(inc[i]);
      @(negedge clk);
    end
    inc = '0;
    read_all_counters();

    // A clear meets increments on every counter in every cycle, so the clear cycle adds nothing.
    write_reg(AddrCtrl, Clear);
    foreach (inc[i]) inc[i] = 16'd1;
    fork
      begin
        expect_t e;
        e = model_write(AddrCtrl, Clear, 4'hF);
        clear_events();
        axil_write(AddrCtrl, Clear, 4'hF, 3, resp);
        check(resp == Okay && n_clear == 1, "clear with increments");
        check(clear_cycle >= aw_hs_cycle && clear_cycle < b_hs_cycle, "clear outside transaction");
      end
      begin
        do begin
          @(posedge clk);
          foreach (inc[i]) m_cnt[i] = dut.u_counters.clear_i ? 32'd0 : m_cnt[i] + 32'(inc[i]);
          @(negedge clk);
        end while (!b_hs_q);
      end
    join
    inc = '0;
    check(m_cnt[0] == 32'(b_hs_cycle - clear_cycle), "increments counted after the clear");
    read_all_counters();

    // External and own increments of CNT_REFUSED add up.
    swap_hold = 1'b1;
    write_reg(AddrSwap, 32'd1);
    inc[CntRefused] = 16'd3;
    fork
      begin
        expect_t e;
        e = model_write(AddrSwap, 32'd1, 4'hF);
        clear_events();
        axil_write(AddrSwap, 32'd1, 4'hF, 3, resp);
        check(resp == Slverr, "second swap request accepted");
      end
      begin
        do begin
          @(posedge clk);
          m_cnt[CntRefused] += 32'd3;
          @(negedge clk);
        end while (!b_hs_q);
      end
    join
    inc = '0;
    read_reg(AddrCounter + 16'(4 * CntRefused));
    complete_swap();

    // A read during steady increments returns a count the counter held.
    foreach (inc[i]) inc[i] = 16'd1;
    first = cycle;
    fork
      axil_read(AddrCounter + 16'(4 * 3), 3, data, resp);
      begin
        do begin
          @(posedge clk);
          foreach (inc[i]) m_cnt[i] += 32'(inc[i]);
          @(negedge clk);
        end while (!r_hs_q);
      end
    join
    inc = '0;
    check(resp == Okay, "counter read refused");
    check(
        data >= m_cnt[3] - 32'(r_hs_cycle + 1 - first) && data < m_cnt[3], $sformatf(
        "counter read %0d outside %0d..%0d", data, m_cnt[3] - 32'(r_hs_cycle + 1 - first), m_cnt[3]
        ));
    read_all_counters();
  endtask

  task automatic test_params();
    logic [31:0] words[4];
    $display("test: parameter staging and shadow read-back");
    swap_hold = 1'b1;
    for (int n = 0; n < 6; n++) begin
      int c = (n == 5) ? Channels - 1 : $urandom_range(Channels - 1, 0);
      int s = n % 3;
      foreach (words[w]) words[w] = $urandom;
      for (int w = 0; w < 4; w++) write_reg(param_addr(c, s, w), words[w]);
      for (int w = 0; w < 4; w++) read_reg(param_addr(c, s, w));
    end

    // Staging is shared: words 0 to 2 come from the last writes of any entry.
    write_reg(param_addr(10, 0, 0), 32'h0000_0A00);
    write_reg(param_addr(11, 1, 1), 32'h0000_0B01);
    write_reg(param_addr(12, 2, 2), 32'h0000_0C02);
    write_reg(param_addr(13, 0, 3), 32'h0000_0D03);
    write_reg(param_addr(14, 1, 3), 32'h0000_0E03);
    write_reg(param_addr(14, 1, 1), 32'h0000_0F01);
    write_reg(param_addr(15, 2, 3), 32'h0000_1003);
    for (int c = 10; c < 16; c++) for (int w = 0; w < 4; w++) read_reg(param_addr(c, c % 3, w));

    // A pending swap locks the window and refuses a second request.
    write_reg(AddrSwap, 32'd1);
    check(swap_pending, "swap not pending");
    read_reg(AddrSwap);
    read_reg(AddrStatus);
    read_reg(AddrRSwap);
    write_reg(AddrSwap, 32'd1);
    write_reg(AddrSwap, 32'd0);
    write_reg(param_addr(1, 0, 0), 32'h1111_1111);
    write_reg(param_addr(1, 0, 3), 32'h2222_2222);
    write_reg(param_addr(1, 3, 3), 32'h2222_2222);
    write_reg(param_addr(1, 0, 3), 32'h2222_2222, 4'h7);
    read_reg(param_addr(1, 0, 0));
    read_reg(param_addr(1, 3, 0));
    read_reg(AddrCounter + 16'(4 * CntRefused));
    complete_swap();
    read_reg(AddrStatus);
    for (int w = 0; w < 4; w++) read_reg(param_addr(1, 0, w));

    // Restart completes a pending swap.
    write_reg(AddrSwap, 32'd1);
    drained = 1'b1;
    write_reg(AddrCtrl, Restart);
    read_reg(AddrStatus);
    write_reg(param_addr(1, 0, 3), 32'h3333_3333);
    read_reg(param_addr(1, 0, 3));

    // A swap that completes at once
    swap_hold = 1'b0;
    write_reg(AddrSwap, 32'd1);
    read_reg(AddrStatus);
    write_reg(AddrSwap, 32'd1);
    swap_hold = 1'b1;
  endtask

  task automatic test_same_cycle();
    logic [1:0] wresp;
    logic [1:0] rresp;
    logic [31:0] rdata;
    expect_t we;
    $display("test: read and write in one cycle");
    drained = 1'b1;
    for (int n = 0; n < 8; n++) begin
      logic [31:0] value = $urandom;
      we = model_write(AddrRoundStart, value, 4'hF);
      clear_events();
      fork
        axil_write(AddrRoundStart, value, 4'hF, 0, wresp);
        axil_read(AddrRoundStart, 0, rdata, rresp);
      join
      check(wresp == Okay && rresp == Okay, "same-cycle responses");
      check(b_hs_cycle < ar_hs_cycle, "read accepted before the write");
      check(rdata == {16'd0, value[15:0]}, $sformatf(
            "same-cycle read %h, expected %h", rdata, value[15:0]));
    end

    // A read wins over a write whose data is not there yet.
    for (int n = 0; n < 4; n++) begin
      logic [31:0] old = {16'd0, m_round_start};
      logic [31:0] value = $urandom;
      clear_events();
      fork
        begin
          we = model_write(AddrRoundStart, value, 4'hF);
          fork
            drive_aw(AddrRoundStart, 0, resets);
            drive_w(value, 4'hF, 4, resets);
          join
          req.b_ready = 1'b1;
          do @(negedge clk); while (!b_hs_q);
          req.b_ready = 1'b0;
        end
        axil_read(AddrRoundStart, 0, rdata, rresp);
      join
      check(r_hs_cycle < aw_hs_cycle, "read behind an incomplete write");
      check(rdata == old, "read behind an incomplete write saw the write");
      check_outputs("incomplete write");
    end
  endtask

  task automatic test_reset_mid_transaction();
    logic [ 1:0] resp;
    logic [31:0] data;
    $display("test: reset in mid-transaction");
    for (int k = 0; k < 24; k++) begin
      drained = 1'b1;
      write_reg(AddrRoundStart, 32'h0000_1234);
      write_reg(AddrMap + 16'(4 * 8), map_entry(1, 0, 0, 8));
      fork
        begin
          if (k % 2 == 0) axil_write(AddrRoundStart, 32'h0000_5678, 4'hF, 3, resp);
          else axil_read(AddrMap + 16'(4 * 8), 3, data, resp);
        end
        begin
          // Late resets land while the response waits for ready.
          cycles(k / 2);
          apply_reset(3);
        end
      join
      bus_idle();
      check(enable == 1'b0 && round_start == '0 && timeout == 24'h01_0000 && depth == 5'd16,
            "registers after reset");
      check(map == '0, "map after reset");

      // First cycle after reset
      if (k % 3 == 0) write_reg(AddrRoundStart, 32'h0000_9ABC, 4'hF, 0);
      else if (k % 3 == 1) read_reg(AddrTimeout, 0);
      else read_reg(AddrMap + 16'(4 * 8), 0);
      read_reg(AddrRoundStart);
      read_all_counters();
    end
  endtask

  function automatic logic [15:0] hist_addr(input int bin);
    return AddrHist + 16'(4 * bin);
  endfunction

  function automatic logic [15:0] capture_addr(input int record, input int word);
    return AddrCapture + 16'(16 * record + 4 * word);
  endfunction

  task automatic test_stats();
    $display("test: statistics registers");
    st_clearing_moments = 1'b0;
    st_clearing_hist = 1'b0;
    st_running = 1'b0;
    st_count = 11'd0;

    // Not frozen: memories and settings refused and counted
    write_reg(AddrStatsCtrl, 32'd0);
    read_reg(hist_addr(5));
    write_reg(AddrHistSelect, 32'h0000_0203);
    write_reg(AddrHistOffset, 32'h1234_5678);
    write_reg(AddrHistShift, 32'h0000_0304);
    write_reg(AddrMomentSelect, 32'h0000_0105);
    write_reg(AddrMomentSelect, 32'h0000_0305);
    read_reg(AddrCounter + 16'(4 * CntRefused));

    // Frozen
    write_reg(AddrStatsCtrl, 32'hFFFF_FFF9);
    read_reg(AddrStatsCtrl);
    read_reg(AddrStatsStatus);
    write_reg(AddrHistSelect, 32'hFFFF_FFFF);
    write_reg(AddrHistOffset, 32'h8001_7FFF);
    write_reg(AddrHistShift, 32'hFFFF_FFFF);
    for (int a = int'(AddrHistSelect); a <= int'(AddrHistShift); a += 4) read_reg(16'(a));
    for (int n = 0; n < 8; n++) read_reg(hist_addr((n == 7) ? 4095 : $urandom_range(4095, 0)));
    for (int n = 0; n < 6; n++) begin
      int c = (n == 5) ? Channels - 1 : $urandom_range(Channels - 1, 0);
      write_reg(AddrMomentSelect, {$urandom_range(1 << 21, 0), 2'(n % 3), 8'(c)});
      read_reg(AddrMomentSelect);
      for (int i = 0; i < 12; i++) read_reg(AddrMoment + 16'(4 * i));
    end
    write_reg(AddrMomentSelect, 32'h0000_0307);
    read_reg(AddrMomentSelect);

    // Clears while they run are refused; the other clear is not.
    st_clearing_moments = 1'b1;
    read_reg(AddrStatsStatus);
    write_reg(AddrStatsCtrl, 32'h0000_0003);
    write_reg(AddrStatsCtrl, 32'h0000_0005);
    write_reg(AddrMomentSelect, 32'h0000_0001);
    read_reg(AddrMoment);
    read_reg(hist_addr(9));
    st_clearing_moments = 1'b0;
    st_clearing_hist = 1'b1;
    write_reg(AddrStatsCtrl, 32'h0000_0005);
    write_reg(AddrStatsCtrl, 32'h0000_0007);
    read_reg(hist_addr(9));
    write_reg(AddrHistSelect, 32'h0000_0011);
    write_reg(AddrMomentSelect, 32'h0000_0202);
    st_clearing_hist = 1'b0;
    write_reg(AddrStatsCtrl, 32'h0000_0007);
    read_reg(AddrCounter + 16'(4 * CntRefused));

    // Capture: arm, filter and channel; reads refused while running
    write_reg(AddrCaptureCtrl, 32'hFFFF_FFFF);
    read_reg(AddrCaptureCtrl);
    st_running = 1'b1;
    st_count   = 11'd37;
    read_reg(AddrCaptureStatus);
    read_reg(capture_addr(3, 1));
    write_reg(AddrCaptureCtrl, 32'h0000_0501);
    write_reg(AddrCaptureCtrl, 32'h0000_0000);
    st_running = 1'b0;
    st_count   = 11'd1024;
    read_reg(AddrCaptureStatus);
    for (int w = 0; w < 4; w++) read_reg(capture_addr(0, w));
    for (int w = 0; w < 4; w++) read_reg(capture_addr(1023, w));
    for (int n = 0; n < 6; n++)
      read_reg(capture_addr($urandom_range(1023, 0), $urandom_range(3, 0)));
    write_reg(capture_addr(2, 0), 32'd1);
    write_reg(hist_addr(2), 32'd1);
    write_reg(AddrMoment + 16'h4, 32'd1);
    write_reg(AddrCaptureStatus, 32'd1);

    // Unfreeze
    write_reg(AddrStatsCtrl, 32'h0000_0000);
    read_reg(AddrStatsStatus);
    read_reg(AddrMoment + 16'h8);
    read_reg(AddrCounter + 16'(4 * CntRefused));
  endtask

  task automatic test_random();
    $display("test: random transactions");
    clear_map();
    for (int n = 0; n < RandomTransactions; n++) begin
      logic [15:0] addr;
      logic [31:0] data;
      logic [3:0] strb;
      int pick = $urandom_range(99, 0);

      // Conditions between transactions
      if ($urandom_range(9, 0) == 0) idle_increments($urandom_range(4, 1));
      if (!m_enable && $urandom_range(29, 0) == 0) dense_map();
      if ($urandom_range(3, 0) == 0) drained = m_enable ? 1'b0 : 1'($urandom);
      if (m_enable) drained = 1'b0;
      if (swap_pending && $urandom_range(5, 0) == 0) complete_swap();
      swap_hold   = $urandom_range(3, 0) != 0;
      next_r_swap = 16'($urandom);
      if ($urandom_range(7, 0) == 0) begin
        base = 16'($urandom);
        emit_round = 16'($urandom);
      end
      if ($urandom_range(15, 0) == 0) begin
        st_clearing_moments = $urandom_range(3, 0) == 0;
        st_clearing_hist = $urandom_range(3, 0) == 0;
        st_running = $urandom_range(1, 0) == 0;
        st_count = 11'($urandom_range(1024, 0));
      end

      data = $urandom;
      strb = ($urandom_range(9, 0) == 0) ? 4'($urandom) : 4'hF;
      if (pick < 35) begin
        addr = ($urandom_range(3, 0) == 0) ? AddrCtrl : 16'(4 * $urandom_range(11, 0));
        if (addr == AddrCtrl) begin
          data = {
            29'($urandom), $urandom_range(4, 0) == 0, $urandom_range(4, 0) == 0, 1'($urandom)
          };
        end else if (addr == AddrDepth) begin
          data = 32'($urandom_range(31, 0));
        end else if (addr == AddrTimeout && $urandom_range(3, 0) == 0) begin
          data[23:0] = '0;
        end else if (addr == AddrSwap) begin
          data[0] = $urandom_range(3, 0) != 0;
        end
      end else if (pick < 55) begin
        addr = AddrCounter + 16'(4 * $urandom_range(Counters - 1, 0));
      end else if (pick < 72) begin
        int c = ($urandom_range(
            3, 0
        ) == 0) ? $urandom_range(
            Channels - 1, 0
        ) : $urandom_range(
            7, 0
        );
        addr = AddrMap + 16'(4 * c);
        data = map_entry($urandom_range(9, 0) < 6, $urandom_range(3, 0) == 0, $urandom_range(5, 0),
                         $urandom);
        data[30:17] = 14'($urandom);
      end else if (pick < 95) begin
        addr =
            param_addr($urandom_range(Channels - 1, 0), $urandom_range(3, 0), $urandom_range(3, 0));
      end else if (pick < 98) begin
        unique case ($urandom_range(
            3, 0
        ))
          0: addr = AddrStatsCtrl + 16'(4 * $urandom_range(8, 0));
          1: addr = AddrMoment + 16'(4 * $urandom_range(11, 0));
          2: addr = hist_addr($urandom_range(4095, 0));
          default: addr = capture_addr($urandom_range(1023, 0), $urandom_range(3, 0));
        endcase
        if (addr == AddrStatsCtrl) data[2:1] = 2'($urandom_range(3, 0) == 0 ? $urandom : 0);
        if (addr == AddrMomentSelect && $urandom_range(3, 0) != 0)
          data[9:8] = 2'($urandom_range(2, 0));
      end else begin
        addr = 16'($urandom);
      end

      if ($urandom_range(9, 0) < 6) write_reg(addr, data, strb);
      else read_reg(addr);
    end
    read_all_counters();
  endtask

  // WATCHDOG
  initial begin
    repeat (1_000_000) @(posedge clk);
    $fatal(1, "tb_zq_regfile: timeout after %0d checks", checks);
  end

  // MAIN
  initial begin
    bus_idle();
    inc = '0;
    drained = 1'b1;
    base = 16'h0102;
    emit_round = 16'h0304;
    model_reset();

    // A request waits through reset.
    #1 rst_ni = 1'b0;
    req.aw_valid = 1'b1;
    req.w_valid  = 1'b1;
    req.ar_valid = 1'b1;
    cycles(4);
    bus_idle();
    rst_ni = 1'b1;

    test_reset_values();
    test_refusals();
    test_dense();
    test_collisions();
    test_counters();
    test_params();
    test_same_cycle();
    test_reset_mid_transaction();
    test_stats();
    test_random();

    $display("tb_zq_regfile: %0d writes accepted, %0d refused (%0d counted)", n_write_ok,
             n_write_refused, n_counted);
    $display("tb_zq_regfile: %0d enables, %0d restarts, %0d restarts with enable", n_enables,
             n_restarts, n_restart_enables);
    $display("tb_zq_regfile: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_zq_regfile: FAIL");
    $display("tb_zq_regfile: PASS");
    $finish;
  end

endmodule
