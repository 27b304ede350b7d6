// Unit testbench of one ADC feedline, checked against the C model of the front end.
module tb_zq_adc_feedline;
  import zq_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void zqm_fe_reset();
  import "DPI-C" function int zqm_fe_set_static(
    input int decim,
    input int boxcars,
    input int align
  );
  import "DPI-C" function void zqm_fe_set_tone(
    input int tone,
    input int unsigned freq,
    input int unsigned phase
  );
  import "DPI-C" function void zqm_fe_set_kernel_len(
    input int bank,
    input int kernel_len
  );
  import "DPI-C" function void zqm_fe_set_shift(
    input int bank,
    input int tone,
    input int shift
  );
  import "DPI-C" function void zqm_fe_tap_write(
    input int bank,
    input int tap,
    input int tone,
    input int unsigned wdata
  );
  import "DPI-C" function int unsigned zqm_fe_tap_read(
    input int bank,
    input int tap,
    input int tone
  );
  import "DPI-C" function int zqm_fe_trigger(
    input longint unsigned cycle,
    input int lane,
    input int bank,
    output longint unsigned timestamp
  );
  import "DPI-C" function int zqm_fe_word(
    input longint unsigned cycle,
    input int x0,
    input int x1,
    input int x2,
    input int x3
  );
  import "DPI-C" function int zqm_fe_result(
    output int bank,
    output int i[8],
    output int q[8],
    output longint unsigned last_cycle,
    output longint unsigned timestamp
  );
  import "DPI-C" function longint unsigned zqm_fe_window_end();
  import "DPI-C" function int zqm_fe_gen_setup(
    input longint unsigned seed,
    input int nstates,
    input real cond,
    input int unsigned freq[8],
    input real gain,
    input real noise
  );
  import "DPI-C" function int zqm_fe_gen_shot(
    input longint unsigned start,
    input int samples,
    output int states[8]
  );
  import "DPI-C" function void zqm_fe_gen_word(
    input longint unsigned cycle,
    output int x[4]
  );

  localparam int unsigned Banks = 2;
  localparam int unsigned Taps = 256;
  localparam int unsigned FwDoneMax = 4;
  localparam int unsigned QueueDepth = ZqTrigQueueDepth;

  // DUT
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic enable = 1'b0;
  zq_adc_word_t adc = '0;
  logic trig_valid = 1'b0;
  zq_trigger_t trig = '0;
  logic trig_bank = 1'b0;
  logic trig_far = 1'b0;
  logic trig_ready;
  logic entry_valid;
  zq_trig_entry_t entry;
  logic entry_ready = 1'b1;
  logic res_valid;
  zq_window_result_t res;
  logic [ZqDecimW-1:0] decim = 7'd4;
  logic [ZqBoxcarsW-1:0] boxcars = 11'd60;
  logic [ZqAlignW-1:0] align = '0;
  logic [ZqTones-1:0][ZqPhaseW-1:0] freq = '0;
  logic [ZqTones-1:0][ZqPhaseW-1:0] phase = '0;
  logic [Banks-1:0][ZqKernelLenW-1:0] kernel_len = {2{9'd1}};
  logic [Banks-1:0][ZqTones-1:0][ZqOutShiftW-1:0] out_shift = '0;
  logic fw_req = 1'b0;
  logic fw_we = 1'b0;
  logic fw_bank = 1'b0;
  logic [ZqTapAddrW-1:0] fw_tap = '0;
  logic [ZqToneW-1:0] fw_tone = '0;
  zq_tap_t fw_wdata = '0;
  logic fw_done;
  zq_tap_t fw_rdata;
  logic busy;
  logic [Banks-1:0] bank_busy;

  zq_adc_feedline #(
      .Cfg(ZqCfgAdc)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable),
      .adc_i        (adc),
      .trig_valid_i (trig_valid),
      .trig_i       (trig),
      .trig_bank_i  (trig_bank),
      .trig_out_of_range_i(trig_far),
      .trig_swap_late_i   (1'b0),
      .trig_ready_o (trig_ready),
      .entry_valid_o(entry_valid),
      .entry_o      (entry),
      .entry_ready_i(entry_ready),
      .res_valid_o  (res_valid),
      .res_o        (res),
      .decim_i      (decim),
      .boxcars_i    (boxcars),
      .align_i      (align),
      .freq_i       (freq),
      .phase_i      (phase),
      .kernel_len_i (kernel_len),
      .out_shift_i  (out_shift),
      .fw_req_i     (fw_req),
      .fw_we_i      (fw_we),
      .fw_bank_i    (fw_bank),
      .fw_tap_i     (fw_tap),
      .fw_tone_i    (fw_tone),
      .fw_wdata_i   (fw_wdata),
      .fw_done_o    (fw_done),
      .fw_rdata_o   (fw_rdata),
      .busy_o       (busy),
      .bank_busy_o  (bank_busy)
  );

  always #1 clk_i = !clk_i;

  // SAMPLE SOURCES
  typedef enum int {
    SrcZero,
    SrcRandom,  // uniform over s14
    SrcSmall,  // uniform over +-small_amplitude
    SrcExtreme,  // full-scale values and their neighbours
    SrcGen,  // the model's eight-tone generator
    SrcImpulse,  // fixed_value at the samples in impulses, 0 elsewhere
    SrcConst  // fixed_value everywhere
  } source_e;

  source_e source = SrcRandom;
  int small_amplitude = 64;
  int fixed_value = -8192;
  bit impulses[longint unsigned];
  int ready_percent = 100;  // chance of entry_ready_i high in a cycle

  function automatic int extreme_sample();
    case ($urandom_range(7))
      0: return -8192;
      1: return 8191;
      2: return -8191;
      3: return 8190;
      4: return 0;
      5: return -1;
      6: return 1;
      default: return $urandom_range(16383) - 8192;
    endcase
  endfunction

  function automatic zq_adc_word_t make_word(longint unsigned c);
    zq_adc_word_t w;
    int x[4];
    if (source == SrcGen) zqm_fe_gen_word(c, x);
    for (int l = 0; l < ZqWordLanes; l++) begin
      case (source)
        SrcZero: w[l] = '0;
        SrcRandom: w[l] = ZqAdcW'($urandom_range(16383));
        SrcSmall: w[l] = ZqAdcW'($urandom_range(2 * small_amplitude) - small_amplitude);
        SrcExtreme: w[l] = ZqAdcW'(extreme_sample());
        SrcGen: w[l] = ZqAdcW'(x[l]);
        SrcImpulse: w[l] = impulses.exists(4 * c + l) ? ZqAdcW'(fixed_value) : '0;
        SrcConst: w[l] = ZqAdcW'(fixed_value);
        default: w[l] = '0;
      endcase
    end
    return w;
  endfunction

  // EXPECTATIONS
  typedef struct {
    zq_trigger_t     trig;
    longint unsigned timestamp;
    bit              overrun;
    bit              bank;
    bit              out_of_range;
    longint          cycle;
  } entry_exp_t;

  typedef struct {
    int              bank;
    int              i[8];
    int              q[8];
    longint unsigned due;
    longint unsigned start;
  } result_exp_t;

  entry_exp_t entry_q[$];
  result_exp_t result_q[$];
  int windows_open[Banks];
  longint cycle = -1;
  longint next_cycle = 0;
  int unsigned accepted = 0, overruns = 0, entries = 0, results = 0, fw_dones = 0;
  int unsigned errors = 0;
  int unsigned ready_low_full = 0, ready_low_enable = 0;
  int unsigned values = 0, saturated = 0, small_values = 0;
  string test_name;
  longint last_accept = -1;
  longint unsigned last_start = 0;
  bit enable_pulses = 0;
  bit wobble = 0;
  bit verbose = 0;

  // results kept for the spur test
  typedef struct {
    longint unsigned start;
    int i[8];
    int q[8];
  } seen_t;
  bit collect = 0;
  seen_t seen_q[$];

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic bit in_flight();
    return entry_q.size() != 0 || windows_open[0] != 0 || windows_open[1] != 0;
  endfunction

  // FIRMWARE PORT STATE
  bit fw_pending = 0;
  longint fw_req_cycle;
  bit fw_read;
  int unsigned fw_expect;
  bit fw_holding = 0;
  zq_tap_t fw_held;

  // CHECKS AND MODEL, ON THE VALUES OF THE CYCLE THAT ENDS
  bit entry_stalled = 0;
  zq_trig_entry_t entry_last;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_state();
      adc <= make_word(0);
    end else begin
      cycle = cycle + 1;
      next_cycle = cycle + 1;
      check_cycle();
      adc <= make_word(next_cycle);
    end
    entry_ready <= ($urandom_range(99) < ready_percent);
  end

  function automatic void reset_state();
    if (trig_ready !== 1'b0) fail("trig_ready_o high in reset");
    if (entry_valid !== 1'b0) fail("entry_valid_o high in reset");
    if (res_valid !== 1'b0) fail("res_valid_o high in reset");
    if (cycle >= 0 || entry_q.size() != 0 || result_q.size() != 0) zqm_fe_reset();
    cycle = -1;
    next_cycle = 0;
    entry_q.delete();
    result_q.delete();
    windows_open[0] = 0;
    windows_open[1] = 0;
    fw_pending = 0;
    fw_holding = 0;
    entry_stalled = 0;
  endfunction

  function automatic void check_cycle();
    bit ready_expect;
    bit busy_expect;
    logic [1:0] bank_busy_expect;

    // busy flags from the windows open before this edge, and the entry on the port
    bank_busy_expect = {windows_open[1] != 0, windows_open[0] != 0};
    busy_expect = bank_busy_expect != 0 || entry_valid === 1'b1;
    if (busy !== busy_expect) fail($sformatf("busy_o %b, expected %b", busy, busy_expect));
    if (bank_busy !== bank_busy_expect) begin
      fail($sformatf("bank_busy_o %b, expected %b", bank_busy, bank_busy_expect));
    end

    // trigger port
    ready_expect = cycle >= 1 && enable && entry_q.size() < QueueDepth;
    if (cycle >= 1 && enable && !ready_expect) ready_low_full++;
    if (cycle >= 1 && !enable) ready_low_enable++;
    if (trig_ready !== ready_expect) begin
      fail($sformatf("trig_ready_o %b, expected %b (enable %b, %0d entries queued)", trig_ready,
                     ready_expect, enable, entry_q.size()));
    end
    if (trig_valid && trig_ready === 1'b1) accept_trigger();

    // samples into the model
    begin
      int ended;
      ended = zqm_fe_word(cycle, int'(adc[0]), int'(adc[1]), int'(adc[2]), int'(adc[3]));
      if (ended < 0) fail("model out of step with the sample count");
      repeat (ended) begin
        result_exp_t r;
        longint unsigned last_cycle;
        void'(zqm_fe_result(r.bank, r.i, r.q, last_cycle, r.start));
        r.due = last_cycle + ZqFeLatency;
        result_q.push_back(r);
      end
    end

    check_entry();
    check_result();
    check_firmware();
  endfunction

  function automatic void accept_trigger();
    entry_exp_t e;
    e.trig = trig;
    e.bank = trig_bank;
    e.out_of_range = trig_far;
    e.cycle = cycle;
    last_accept = cycle;
    e.overrun = zqm_fe_trigger(cycle, int'(trig.lane), int'(trig_bank), e.timestamp);
    last_start = e.timestamp;
    entry_q.push_back(e);
    if (verbose) begin
      $display("cycle %0d: trigger lane %0d bank %0d, S %0d%s", cycle, trig.lane, trig_bank,
               e.timestamp, e.overrun ? " OVERRUN" : "");
    end
    accepted++;
    if (e.overrun) overruns++;
    else windows_open[trig_bank]++;
  endfunction

  function automatic void check_entry();
    if (entry_stalled) begin
      if (entry_valid !== 1'b1) fail("entry_valid_o dropped before entry_ready_i");
      else if (entry !== entry_last) fail("entry_o changed before entry_ready_i");
    end
    entry_stalled = 0;
    if (entry_valid === 1'b1) begin
      if (entry_q.size() == 0) begin
        fail("entry without an accepted trigger");
      end else begin
        entry_exp_t e = entry_q[0];
        if (e.cycle >= cycle) fail("entry in the cycle of its acceptance");
        if (entry.trig !== e.trig || entry.timestamp !== e.timestamp ||
            entry.overrun !== e.overrun || entry.bank !== e.bank ||
            entry.out_of_range !== e.out_of_range) begin
          fail($sformatf(
               "entry trig %h ts %0d overrun %b bank %b, expected trig %h ts %0d overrun %b bank %b",
               entry.trig, entry.timestamp, entry.overrun, entry.bank, e.trig, e.timestamp,
               e.overrun, e.bank));
        end
        if (entry_ready) begin
          void'(entry_q.pop_front());
          entries++;
        end else begin
          entry_stalled = 1;
          entry_last = entry;
        end
      end
    end else if (entry_valid !== 1'b0) begin
      fail("entry_valid_o unknown");
    end
  endfunction

  function automatic void check_result();
    while (result_q.size() != 0 && result_q[0].due < cycle) begin
      fail($sformatf("no result for the window at %0d, due at cycle %0d", result_q[0].start,
                     result_q[0].due));
      windows_open[result_q[0].bank]--;
      void'(result_q.pop_front());
    end
    if (res_valid === 1'b1) begin
      if (result_q.size() == 0) begin
        fail("result without a window");
      end else begin
        result_exp_t r = result_q.pop_front();
        string diff = "";
        if (r.due != cycle) begin
          fail($sformatf("result of the window at %0d at cycle %0d, due at %0d", r.start, cycle,
                         r.due));
        end
        if (res.bank !== 1'(r.bank)) diff = {diff, $sformatf(" bank %b/%0d", res.bank, r.bank)};
        for (int t = 0; t < ZqTones; t++) begin
          values++;
          if (r.i[t] inside {-32768, 32767}) saturated++;
          if (r.i[t] inside {[-255 : 255]}) small_values++;
          if (res.tone[t].i !== 16'(r.i[t]) || res.tone[t].q !== 16'(r.q[t])) begin
            diff = {diff, $sformatf(" tone %0d (%0d, %0d)/(%0d, %0d)", t, $signed(
                    res.tone[t].i), $signed(res.tone[t].q), r.i[t], r.q[t])};
          end
        end
        if (diff != "") fail($sformatf("window at %0d, seen/expected:%s", r.start, diff));
        if (collect) keep_result(r.start);
        windows_open[r.bank]--;
        results++;
      end
    end else if (res_valid !== 1'b0) begin
      fail("res_valid_o unknown");
    end
  endfunction

  function automatic void check_firmware();
    if (fw_done === 1'b1) begin
      if (!fw_pending) begin
        fail("fw_done_o without a request");
      end else begin
        if (fw_read && fw_rdata !== fw_expect) begin
          fail($sformatf("fw_rdata_o %h, expected %h", fw_rdata, fw_expect));
        end
        fw_pending = 0;
        fw_dones++;
        fw_holding = fw_read;
        fw_held = fw_rdata;
      end
    end else if (fw_done !== 1'b0) begin
      fail("fw_done_o unknown");
    end else if (fw_pending && cycle - fw_req_cycle >= FwDoneMax) begin
      fail($sformatf("no fw_done_o %0d cycles after the request", FwDoneMax));
      fw_pending = 0;
    end else if (fw_holding && fw_rdata !== fw_held) begin
      fail($sformatf("fw_rdata_o %h not held (%h)", fw_rdata, fw_held));
    end

    if (fw_req) begin
      if (fw_pending) fail("firmware request before the previous one is done");
      if (windows_open[fw_bank] != 0 || bank_busy[fw_bank] !== 1'b0) begin
        fail($sformatf("testbench: firmware access to bank %0d in use", fw_bank));
      end
      if (fw_we) zqm_fe_tap_write(int'(fw_bank), int'(fw_tap), int'(fw_tone), fw_wdata);
      fw_pending = 1;
      fw_req_cycle = cycle;
      fw_read = !fw_we;
      fw_expect = zqm_fe_tap_read(int'(fw_bank), int'(fw_tap), int'(fw_tone));
      fw_holding = 0;
    end
  endfunction

  // STIMULUS STEPS, AT THE FALLING EDGE
  task automatic step(int n = 1);
    repeat (n) @(negedge clk_i);
  endtask

  task automatic do_reset(int cycles = 4);
    rst_ni = 1'b0;
    step(cycles);
    rst_ni = 1'b1;
  endtask

  // offer a trigger and hold it until it is accepted
  // With wobble set, a waiting trigger may be withdrawn for a cycle and its bank changes on
  // every cycle, as the epoch controller may change it; the bank of the acceptance cycle counts.
  task automatic offer(zq_trigger_t t, bit bank);
    int unsigned seen_before = accepted;
    trig_valid = 1'b1;
    trig = t;
    trig_bank = bank;
    step();
    while (accepted == seen_before && rst_ni) begin
      if (wobble) begin
        trig_valid = $urandom_range(9) != 0;
        trig_bank = 1'($urandom);
        trig_far = 1'($urandom);
      end
      step();
    end
    trig_valid = 1'b0;
  endtask

  function automatic zq_trigger_t random_trigger(int lane);
    zq_trigger_t t;
    t.lane = 2'(lane);
    t.tone_mask = 8'($urandom);
    t.round = 16'($urandom);
    t.final_round = 1'($urandom);
    t.prepared = 2'($urandom);
    return t;
  endfunction

  // offer a trigger so that its window starts at sample start (acceptance as planned when
  // ready is high then)
  task automatic offer_start(longint unsigned start, bit bank);
    longint unsigned named = start - align;
    while (next_cycle < longint'(named / 4)) step();
    offer(random_trigger(int'(named % 4)), bank);
  endtask

  task automatic wait_idle(int limit = 20000);
    int waited = 0;
    while ((in_flight() || busy !== 1'b0) && waited < limit) begin
      step();
      waited++;
    end
    if (waited >= limit) fail("feedline not idle");
  endtask

  task automatic wait_bank_free(bit bank);
    int waited = 0;
    while ((windows_open[bank] != 0 || bank_busy[bank] !== 1'b0) && waited < 20000) begin
      step();
      waited++;
    end
    if (waited >= 20000) fail($sformatf("bank %0d never free", bank));
  endtask

  task automatic fw_access(bit we, bit bank, int tap, int tone, int unsigned wdata = 0);
    int unsigned seen_before = fw_dones;
    int waited = 0;
    fw_req = 1'b1;
    fw_we = we;
    fw_bank = bank;
    fw_tap = 8'(tap);
    fw_tone = 3'(tone);
    fw_wdata = wdata;
    step();
    fw_req = 1'b0;
    fw_we = 1'($urandom);
    fw_wdata = $urandom;
    while (fw_dones == seen_before && waited < 8 && rst_ni) begin
      step();
      waited++;
    end
  endtask

  // STATIC SETTINGS, ONLY WHILE IDLE AND DISABLED
  int cur_decim = 4, cur_boxcars = 60, cur_align = 0;
  int unsigned cur_freq[8], cur_phase[8];

  task automatic set_static(int d, int b, int a, int unsigned f[8], int unsigned p[8]);
    wait_idle();
    enable = 1'b0;
    step();
    decim = 7'(d);
    boxcars = 11'(b);
    align = 5'(a);
    if (zqm_fe_set_static(d, b, a) != 0) fail($sformatf("testbench: D %0d B %0d", d, b));
    for (int t = 0; t < ZqTones; t++) begin
      freq[t] = f[t];
      phase[t] = p[t];
      zqm_fe_set_tone(t, f[t], p[t]);
    end
    cur_decim = d;
    cur_boxcars = b;
    cur_align = a;
    cur_freq = f;
    cur_phase = p;
    step();
    enable = 1'b1;
  endtask

  function automatic int window_len();
    return cur_decim * cur_boxcars;
  endfunction

  // KERNEL SETTINGS OF A BANK NO WINDOW USES
  task automatic set_bank(bit bank, int len, int shift[8]);
    wait_bank_free(bank);
    kernel_len[bank] = 9'(len);
    zqm_fe_set_kernel_len(bank, len);
    for (int t = 0; t < ZqTones; t++) begin
      out_shift[bank][t] = 6'(shift[t]);
      zqm_fe_set_shift(bank, t, shift[t]);
    end
  endtask

  function automatic int unsigned random_tap(int bits);
    int unsigned w;
    case ($urandom_range(bits == 15 ? 15 : 127))
      0: w = 32'h8000_8000;
      1: w = 32'h7fff_7fff;
      2: w = 32'h8000_7fff;
      3: w = 32'h0000_0001;
      default: begin
        int span = 1 << bits;
        w = {16'($urandom_range(2 * span - 1) - span), 16'($urandom_range(2 * span - 1) - span)};
      end
    endcase
    return w;
  endfunction

  task automatic load_kernel(bit bank, int bits, int taps = Taps);
    for (int k = 0; k < taps; k++) begin
      for (int t = 0; t < ZqTones; t++) fw_access(1'b1, bank, k, t, random_tap(bits));
    end
  endtask

  // a shift between one that suits a random walk over the window and one that suits a sum
  // of equal terms, each bringing the point near full scale
  function automatic int fitting_shift(int amplitude, int tap_bits, int spread);
    real unit = amplitude * 4.0 * (2.0 ** tap_bits);
    int lo = 0, hi = 0, s;
    while (lo < ZqOutShiftMax && unit * $sqrt(real'(window_len())) / (2.0 ** lo) > 16384.0) lo++;
    while (hi < ZqOutShiftMax && unit * real'(window_len()) / (2.0 ** hi) > 16384.0) hi++;
    s = $urandom_range(hi + spread, lo) - spread;
    return s < 0 ? 0 : (s > ZqOutShiftMax ? ZqOutShiftMax : s);
  endfunction

  function automatic void keep_result(longint unsigned start);
    seen_t s;
    s.start = start;
    for (int t = 0; t < ZqTones; t++) begin
      s.i[t] = $signed(res.tone[t].i);
      s.q[t] = $signed(res.tone[t].q);
    end
    seen_q.push_back(s);
  endfunction

  `include "tb_feedline_tests.svh"

  // TEST SELECTION
  initial begin
    int max_cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    verbose = $test$plusargs("verbose");
    if (ZqFeLatency > 16) fail($sformatf("ZqFeLatency %0d is over 16", ZqFeLatency));
    for (int t = 0; t < ZqTones; t++) begin
      cur_freq[t] = 0;
      cur_phase[t] = 0;
    end
    fork
      begin
        step(max_cycles);
        fail($sformatf("watchdog: %0d cycles", max_cycles));
        finish();
      end
    join_none
    rst_ni = 1'b0;
    step(4);
    rst_ni = 1'b1;
    enable = 1'b1;
    run_test(test_name);
    wait_idle();
    step(4);
    finish();
  end

  function automatic void finish();
    $display("feedline %s: %0d triggers (%0d overrun), %0d entries, %0d results, %0d firmware",
             test_name, accepted, overruns, entries, results, fw_dones);
    $display("feedline %s: %0d I values compared, %0d saturated, %0d within +-255", test_name,
             values, saturated, small_values);
    $display("feedline %s: ready low %0d cycles with the queue full, %0d disabled", test_name,
             ready_low_full, ready_low_enable);
    if (errors != 0) $fatal(1, "feedline %s: %0d errors", test_name, errors);
    $display("feedline %s: PASS", test_name);
    $finish;
  endfunction

endmodule
