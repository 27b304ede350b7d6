// SETTINGS
function automatic void random_tones(output int unsigned f[8], output int unsigned p[8]);
  for (int t = 0; t < ZqTones; t++) begin
    case ($urandom_range(7))
      0: f[t] = 32'h5555_5555;
      1: f[t] = 32'h2AAA_AAAB;
      2: f[t] = 32'h2000_0000;
      3: f[t] = 32'h0;
      default: f[t] = $urandom;
    endcase
    p[t] = $urandom;
  end
endfunction

// a window length of 240 to max_len samples, D biased to the small end
function automatic void random_window(int max_len, output int d, output int b);
  int lo, hi;
  d = $urandom_range(3) == 0 ? 4 : ($urandom_range(1) ? $urandom_range(4, 12) : $urandom_range(4, 64));
  lo = (ZqWindowMin + d - 1) / d;
  hi = max_len / d;
  if (hi > 1200) hi = 1200;
  if (hi < lo) hi = lo;
  b = $urandom_range(lo, hi);
endfunction

function automatic int random_len();
  case ($urandom_range(5))
    0: return 1;
    1: return Taps;
    2: return cur_boxcars < Taps ? cur_boxcars : Taps;
    3: return cur_boxcars > 1 && cur_boxcars <= Taps ? cur_boxcars - 1 : 1;
    default: return $urandom_range(1, Taps);
  endcase
endfunction

task automatic random_bank(bit bank, int amplitude, int tap_bits);
  int shift[8];
  for (int t = 0; t < ZqTones; t++) begin
    shift[t] = $urandom_range(9) == 0 ? $urandom_range(ZqOutShiftMax) : fitting_shift(
        amplitude, tap_bits, 3);
  end
  set_bank(bank, random_len(), shift);
endtask

task automatic choose_source(output int amplitude);
  case ($urandom_range(5))
    0: begin
      source = SrcRandom;
      amplitude = 8192;
    end
    1: begin
      source = SrcExtreme;
      amplitude = 8192;
    end
    2: begin
      source = SrcSmall;
      small_amplitude = $urandom_range(1) ? $urandom_range(1, 4) : 1 << $urandom_range(3, 8);
      amplitude = small_amplitude;
    end
    default: begin
      source = SrcGen;
      amplitude = 2048;
    end
  endcase
endtask

// WINDOW PLANNING
function automatic longint unsigned earliest_start(int margin);
  return 4 * (next_cycle + margin) + align;
endfunction

// next window start after the current end E: overrun, zero gap, short or long gap
function automatic longint unsigned next_start(int kind);
  longint unsigned e = zqm_fe_window_end();
  longint unsigned s;
  case (kind)
    0: s = e > longint'(window_len()) ? e - $urandom_range(1, window_len()) : 0;
    1: s = e;
    2: s = e + $urandom_range(1, 3);
    3: s = e + $urandom_range(4, 40);
    default: s = e + $urandom_range(41, 400);
  endcase
  if (s < earliest_start(2)) s = earliest_start(2) + $urandom_range(3);
  return s;
endfunction

function automatic int random_gap_kind();
  int r = $urandom_range(99);
  return r < 15 ? 0 : (r < 35 ? 1 : (r < 55 ? 2 : (r < 85 ? 3 : 4)));
endfunction

task automatic window_at(longint unsigned s, bit bank);
  if (source == SrcGen && s >= zqm_fe_window_end()) begin
    int states[8];
    void'(zqm_fe_gen_shot(s, window_len(), states));
  end
  if (enable_pulses && $urandom_range(19) == 0) begin
    enable = 1'b0;
    step($urandom_range(1, 4));
    enable = 1'b1;
  end
  offer_start(s, bank);
endtask

// RANDOM TRAFFIC
int tap_bits[Banks];

task automatic load_bank(bit bank);
  case ($urandom_range(2))
    0: tap_bits[bank] = $urandom_range(0, 3);
    1: tap_bits[bank] = $urandom_range(4, 14);
    default: tap_bits[bank] = 15;
  endcase
  load_kernel(bank, tap_bits[bank]);
endtask

task automatic test_random();
  int phases, windows;
  int unsigned gen_freq[8];
  if (!$value$plusargs("phases=%d", phases)) phases = 24;
  if (!$value$plusargs("windows=%d", windows)) windows = 16;
  for (int t = 0; t < ZqTones; t++) gen_freq[t] = 32'h0400_0000 + t * 32'h0800_0000;
  void'(zqm_fe_gen_setup($urandom, 2 + $urandom_range(1), 1.0 + $urandom_range(3), gen_freq,
                         0.3, 8.0));
  load_bank(0);
  load_bank(1);
  enable_pulses = 1;

  for (int ph = 0; ph < phases; ph++) begin
    int d, b, amplitude;
    int unsigned f[8], p[8];
    bit bank = ph[0];
    bit mixed = $urandom_range(3) == 0;
    bit done = 0;
    wait_idle();
    random_window($urandom_range(3) == 0 ? ZqWindowMax : 800, d, b);
    choose_source(amplitude);
    random_tones(f, p);
    if (source == SrcGen) f = gen_freq;
    set_static(d, b, $urandom_range(3) == 0 ? 0 : $urandom_range(31), f, p);
    random_bank(bank, amplitude, tap_bits[bank]);
    if (mixed) random_bank(!bank, amplitude, tap_bits[!bank]);
    ready_percent = $urandom_range(2) == 0 ? 100 : $urandom_range(20, 90);
    wobble = mixed;
    $display("phase %0d: D %0d B %0d ALIGN %0d source %s bank %0d%s K %0d/%0d", ph, d, b,
             cur_align, source.name(), bank, mixed ? " mixed" : "", kernel_len[0],
             kernel_len[1]);

    fork
      begin
        for (int w = 0; w < windows; w++) begin
          window_at(next_start(random_gap_kind()), mixed ? 1'($urandom) : bank);
          if ($urandom_range(7) == 0) begin
            // a burst of triggers on consecutive cycles, mostly OVERRUN
            repeat ($urandom_range(2, 8)) offer(random_trigger($urandom_range(3)), mixed ? 1'($urandom) : bank);
          end
        end
        done = 1;
      end
      if (!mixed) begin
        // the other bank gets new taps while this one runs
        wait_bank_free(!bank);
        random_bank(!bank, amplitude, tap_bits[!bank]);
        while (!done) begin
          int tap = $urandom_range(Taps - 1), tone = $urandom_range(ZqTones - 1);
          if ($urandom_range(1)) fw_access(1'b1, !bank, tap, tone, random_tap(tap_bits[!bank]));
          else fw_access(1'b0, !bank, tap, tone);
          step($urandom_range(6));
        end
      end
    join
  end
endtask

task automatic test_random_init();
  // the kernels and every setting come from random start values until written
  test_random();
endtask

// DIRECTED: GAPS OF 0 TO 3 SAMPLES AT EVERY START LANE
task automatic gap_pairs(int d, int b, int a);
  int unsigned f[8], p[8];
  random_tones(f, p);
  set_static(d, b, a, f, p);
  for (int lane = 0; lane < 4; lane++) begin
    for (int gap = 0; gap < 4; gap++) begin
      longint unsigned s;
      bit bank = 1'($urandom);
      random_bank(bank, 8192, tap_bits[bank]);
      random_bank(!bank, 8192, tap_bits[!bank]);
      s = earliest_start(4);
      if (s < zqm_fe_window_end() + 8) s = zqm_fe_window_end() + 8 + $urandom_range(20);
      s = s - (s - a) % 4 + lane;
      window_at(s, bank);
      if (last_start != s) fail($sformatf("testbench: window planned at %0d started at %0d", s, last_start));
      window_at(last_start + window_len() + gap, !bank);
    end
  end
  // a chain of zero-gap windows
  for (int w = 0; w < 6; w++) window_at(next_start(1), 1'(w));
endtask

task automatic test_gaps();
  load_bank(0);
  load_bank(1);
  source = SrcRandom;
  gap_pairs(4, 60, 0);
  gap_pairs(4, 60, 31);
  gap_pairs(4, 60, 2);
  gap_pairs(5, 48, 1);
  gap_pairs(7, 35, 5);
  gap_pairs(6, 41, 3);
  gap_pairs(64, 4, 0);
  gap_pairs(63, 4, 30);
  gap_pairs(9, 27, 7);
endtask

// DIRECTED: OVERRUN AND A FULL QUEUE
task automatic test_overrun();
  int unsigned f[8], p[8];
  longint unsigned s;
  load_bank(0);
  load_bank(1);
  source = SrcRandom;
  random_tones(f, p);
  set_static(4, 60, 3, f, p);
  random_bank(0, 8192, tap_bits[0]);
  random_bank(1, 8192, tap_bits[1]);

  // overlaps of a running window, its last sample, and a waiting window
  window_at(earliest_start(4), 0);
  s = last_start;
  window_at(s + 1, 1);
  window_at(s + window_len() - 1, 1);
  window_at(s + window_len(), 1);
  window_at(s + 2 * window_len() - 4, 0);
  window_at(s + 2 * window_len() - 1, 0);
  window_at(s + 2 * window_len(), 0);
  wait_idle();

  // a trigger on every cycle, entries taken at once
  for (int n = 0; n < 300; n++) offer(random_trigger($urandom_range(3)), 1'(n / 70));
  wait_idle();

  // the queue fills behind a low entry_ready_i, and held triggers wait for ready
  for (int round = 0; round < 6; round++) begin
    int hold = $urandom_range(5, 80);
    ready_percent = 0;
    fork
      for (int n = 0; n < 12; n++) offer(random_trigger($urandom_range(3)), 1'(round));
      begin
        step(hold);
        ready_percent = round < 3 ? 100 : 35;
      end
    join
    wait_idle();
  end
  ready_percent = 100;

  // the same with random ready on every cycle and triggers offered on every cycle
  ready_percent = 30;
  for (int n = 0; n < 400; n++) offer(random_trigger($urandom_range(3)), 1'($urandom));
  ready_percent = 100;
endtask

// DIRECTED: RESET IN MID-WINDOW
task automatic test_reset();
  int unsigned f[8], p[8];
  int cut_tap, cut_tone;
  load_bank(0);
  load_bank(1);
  source = SrcRandom;
  for (int round = 0; round < 8; round++) begin
    int d, b;
    longint unsigned s;
    random_window(600, d, b);
    random_tones(f, p);
    set_static(d, b, $urandom_range(31), f, p);
    random_bank(0, 8192, tap_bits[0]);
    random_bank(1, 8192, tap_bits[1]);

    // one window running, one waiting and entries held in the queue; in odd rounds both
    // windows use bank 0 and a firmware write to bank 1 is cut by the reset
    ready_percent = 0;
    s = earliest_start(3);
    window_at(s, 0);
    window_at(s + window_len(), !round[0]);
    offer(random_trigger(0), 1);
    step($urandom_range(window_len() / 8, window_len() / 4 + 10));

    // reset with a trigger offered through it and from the first cycle after it; in odd rounds
    // that trigger takes bank 0, so no window reads the cut tap before it is written again
    if (round[0]) begin
      cut_tap = $urandom_range(Taps - 1);
      cut_tone = $urandom_range(ZqTones - 1);
      fw_req = 1'b1;
      fw_we = 1'b1;
      fw_bank = 1'b1;
      fw_tap = 8'(cut_tap);
      fw_tone = 3'(cut_tone);
      fw_wdata = random_tap(tap_bits[1]);
      step();
      fw_req = 1'b0;
      step($urandom_range(1));
    end
    trig_valid = 1'b1;
    trig = random_trigger($urandom_range(3));
    trig_bank = round[0] ? 1'b0 : 1'($urandom);
    rst_ni = 1'b0;
    ready_percent = 100;
    step($urandom_range(1, 5));
    rst_ni = 1'b1;
    begin
      int unsigned seen_before = accepted;
      do step(); while (accepted == seen_before);
      trig_valid = 1'b0;
      if (last_accept != 1) fail($sformatf("first trigger after reset accepted at %0d", last_accept));
    end

    // the cut write may or may not have landed: the tap is written again, and the other
    // tones of its word must have kept their taps
    if (round[0]) begin
      wait_bank_free(1);
      fw_access(1'b1, 1, cut_tap, cut_tone, random_tap(tap_bits[1]));
      for (int t = 0; t < ZqTones; t++) fw_access(1'b0, 1, cut_tap, t);
    end

    // the kernels kept their taps through reset
    wait_bank_free(!trig_bank);
    for (int n = 0; n < 8; n++) fw_access(1'b0, !trig_bank, $urandom_range(Taps - 1), n);
    wait_idle();
    window_at(next_start(3), 0);
    window_at(next_start(1), 1);
  end
endtask

// DIRECTED: FIRMWARE ON THE IDLE BANK DURING TRAFFIC
task automatic test_fw_traffic();
  int unsigned f[8], p[8];
  load_bank(0);
  load_bank(1);
  source = SrcRandom;
  for (int round = 0; round < 6; round++) begin
    bit bank = round[0];
    bit done = 0;
    int d, b;
    random_window(400, d, b);
    random_tones(f, p);
    set_static(d, b, $urandom_range(31), f, p);
    random_bank(bank, 8192, tap_bits[bank]);
    fork
      begin
        for (int w = 0; w < 10; w++) window_at(next_start($urandom_range(1, 2)), bank);
        done = 1;
      end
      begin
        wait_bank_free(!bank);
        random_bank(!bank, 8192, tap_bits[!bank]);
        while (!done) begin
          // a write, then the same word's other tones and the neighbouring taps read back
          int tap = $urandom_range(Taps - 1), tone = $urandom_range(ZqTones - 1);
          fw_access(1'b1, !bank, tap, tone, random_tap(tap_bits[!bank]));
          fw_access(1'b0, !bank, tap, tone);
          fw_access(1'b0, !bank, tap, (tone + 1) % ZqTones);
          fw_access(1'b0, !bank, (tap + 1) % Taps, tone);
          fw_access(1'b0, !bank, (tap + Taps - 1) % Taps, tone);
          fw_access(1'b1, !bank, $urandom_range(Taps - 1), $urandom_range(7),
                    random_tap(tap_bits[!bank]));
        end
      end
    join
  end
endtask

// DIRECTED: LIMITS OF THE SETTINGS AND OF THE ARITHMETIC
// Full-scale constant samples at FREQ 0 and taps of -32768 give the largest boxcar sums and
// kernel products; the shifts range from saturation to 47.
task automatic limits_run(int d, int b, int a, int len, int unsigned tap, int x);
  int unsigned f[8], p[8];
  int shift[8] = '{0, 12, 26, 27, 28, 29, 40, 47};
  for (int t = 0; t < ZqTones; t++) begin
    f[t] = t < 4 ? 0 : $urandom;
    p[t] = t < 2 ? 0 : $urandom;
  end
  set_static(d, b, a, f, p);
  for (int bank = 0; bank < Banks; bank++) begin
    wait_bank_free(bank);
    for (int k = 0; k < Taps; k++) begin
      for (int t = 0; t < ZqTones; t++) begin
        if (k < len || k == Taps - 1 || $urandom_range(15) == 0) begin
          fw_access(1'b1, bank, k, t, k == len - 1 || bank == 1 ? tap : random_tap(15));
        end
      end
    end
    set_bank(bank, len, shift);
  end
  source = SrcConst;
  fixed_value = x;
  window_at(next_start(3), 0);
  window_at(next_start(1), 1);
  window_at(next_start(2), 0);
  wait_idle();
endtask

task automatic test_limits();
  load_bank(0);
  load_bank(1);
  limits_run(4, 1200, 31, 256, 32'h8000_8000, -8192);
  limits_run(4, 1200, 0, 1, 32'h8000_8000, 8191);
  limits_run(64, 75, 17, 256, 32'h8000_7fff, -8192);
  limits_run(64, 4, 3, 256, 32'h7fff_8000, 8191);
  limits_run(4, 60, 31, 256, 32'h8000_8000, -8192);
  limits_run(5, 960, 29, 200, 32'h8000_8000, -8192);
  limits_run(13, 19, 1, 19, 32'h0001_0000, 8191);
  source = SrcExtreme;
  begin
    int unsigned f[8], p[8];
    int shift[8];
    random_tones(f, p);
    set_static(4, 1200, 30, f, p);
    for (int t = 0; t < ZqTones; t++) shift[t] = $urandom_range(20, ZqOutShiftMax);
    set_bank(0, Taps, shift);
    set_bank(1, $urandom_range(1, Taps), shift);
    for (int w = 0; w < 6; w++) window_at(next_start($urandom_range(1, 3)), 1'(w));
  end
endtask

// DIRECTED: WINDOWS AFTER LONG IDLE STRETCHES
// The sample count runs on while no window is open, so phases must not depend on how long
// the feedline was idle or on when FREQ and PHASE were last set.
task automatic test_idle();
  int unsigned f[8], p[8];
  int gaps[$] = '{1000, 8000, 16000, 16300, 16400, 17000, 33000, 70000};
  load_bank(0);
  load_bank(1);
  source = SrcRandom;
  foreach (gaps[n]) begin
    random_tones(f, p);
    set_static(4, 60, 0, f, p);
    random_bank(0, 8192, tap_bits[0]);
    step(gaps[n]);
    $display("idle %0d cycles, window at cycle %0d", gaps[n], next_cycle);
    window_at(next_start(3), 0);
    step(gaps[n]);
    $display("idle %0d cycles, window at cycle %0d", gaps[n], next_cycle);
    window_at(next_start(3), 0);
    wait_idle();
  end
endtask

// DIRECTED: THE LO AT SINGLE SAMPLES OF LONG WINDOWS
// One impulse of -8192 per window, K = 1 with the tap 1 and shift 0: each tone's point is
// exactly (-cos, sin) at the impulse, so any phase error anywhere in the window shows.
task automatic test_nco_phase();
  int shift[8] = '{default: 0};
  source = SrcImpulse;
  fixed_value = -8192;
  for (int round = 0; round < 12; round++) begin
    int unsigned f[8], p[8];
    int d, b;
    random_window(round < 4 ? ZqWindowMax : 1200, d, b);
    random_tones(f, p);
    set_static(d, b, $urandom_range(31), f, p);
    for (int bank = 0; bank < Banks; bank++) begin
      set_bank(bank, 1, shift);
      for (int t = 0; t < ZqTones; t++) fw_access(1'b1, bank, 0, t, 32'h0000_0001);
    end
    $display("nco_phase %0d: D %0d B %0d ALIGN %0d", round, d, b, cur_align);
    for (int w = 0; w < 10; w++) begin
      longint unsigned s = next_start($urandom_range(1, 4));
      int at = w < 2 ? (w == 0 ? 0 : window_len() - 1) : $urandom_range(window_len() - 1);
      impulses[s+at] = 1;
      window_at(s, 1'(w));
      if (last_start != s) impulses[last_start+at] = 1;
    end
    wait_idle();
    impulses.delete();
  end
  source = SrcRandom;
endtask

// DIRECTED: A WINDOW IN THE FIRST WORD AFTER NEW SETTINGS
// Constant samples of -8000 / D and the kernel (1, 0, 0 ...) with K = 2 give the exact sum of
// the first boxcar's mixed samples, below full scale at shift 0, so a phase or a length left
// over from the previous settings shows. The trigger is offered in the cycle enable_i rises.
task automatic test_fresh();
  int shift[8] = '{default: 0};
  for (int bank = 0; bank < Banks; bank++) begin
    for (int t = 0; t < ZqTones; t++) begin
      fw_access(1'b1, bank, 0, t, 32'h0000_0001);
      fw_access(1'b1, bank, 1, t, 32'h0000_0000);
    end
    set_bank(bank, 2, shift);
  end
  source = SrcConst;
  for (int round = 0; round < 40; round++) begin
    int unsigned f[8], p[8];
    int d, b;
    random_window(round[0] ? 400 : 1200, d, b);
    random_tones(f, p);
    wait_idle();
    fixed_value = -8000 / d;
    set_static(d, b, $urandom_range(3) == 0 ? $urandom_range(31) : $urandom_range(3), f, p);
    offer(random_trigger($urandom_range(3)), 1'(round));
    if (last_accept != next_cycle - 1 || enable !== 1'b1) fail("testbench: trigger not taken at once");
    window_at(next_start($urandom_range(1, 2)), 1'(round + 1));
  end
  wait_idle();
  source = SrcRandom;
endtask

// NCO SPURS
// Every window holds one impulse of -8192, where the mixer gives exactly (-cos, sin), and the
// kernel is one tap of 1 with shift 0, so each tone's point is the LO at the impulse. With
// PHASE[t] = P + 512 t FREQ and the impulse at sample w of window w, tone t of window w is
// the LO at step 512 t + w of one run at FREQ.
task automatic nco_series(int fd, int unsigned f);
  localparam int Windows = 512;
  int unsigned fr[8], ph[8], p0 = $urandom;
  longint unsigned s;
  int shift[8];
  int cosv[8 * Windows], sinv[8 * Windows];
  for (int t = 0; t < ZqTones; t++) begin
    fr[t] = f;
    ph[t] = p0 + 32'(t * Windows) * f;
    shift[t] = 0;
  end
  set_static(4, Windows / 4, 0, fr, ph);
  set_bank(0, 1, shift);
  for (int t = 0; t < ZqTones; t++) fw_access(1'b1, 0, 0, t, 32'h0000_0001);

  s = earliest_start(8);
  s -= s % 4;
  impulses.delete();
  for (int w = 0; w < Windows; w++) impulses[s+w*window_len()+w] = 1;
  seen_q.delete();
  collect = 1;
  for (int w = 0; w < Windows; w++) window_at(s + w * window_len(), 0);
  wait_idle();
  collect = 0;

  if (seen_q.size() != Windows) begin
    fail($sformatf("spur run: %0d windows seen", seen_q.size()));
    return;
  end
  for (int w = 0; w < Windows; w++) begin
    if (seen_q[w].start != s + w * window_len()) fail("spur run: a window moved");
    for (int t = 0; t < ZqTones; t++) begin
      cosv[t*Windows+w] = -seen_q[w].i[t];
      sinv[t*Windows+w] = seen_q[w].q[t];
    end
  end
  $fdisplay(fd, "series %0d %0d %0d", f, p0, 8 * Windows);
  for (int m = 0; m < 8 * Windows; m++) $fdisplay(fd, "%0d %0d", cosv[m], sinv[m]);
endtask

task automatic test_nco_spurs();
  string path;
  int fd;
  int unsigned worst[$] = '{32'd1431655765, 32'd715827883, 32'd536870912, 32'd2863311531};
  int extra;
  if (!$value$plusargs("nco_dump=%s", path)) path = "nco_dump_spurs.txt";
  if (!$value$plusargs("random_freqs=%d", extra)) extra = 2;
  for (int n = 0; n < extra; n++) worst.push_back($urandom);
  fd = $fopen(path, "w");
  if (fd == 0) begin
    fail($sformatf("cannot write %s", path));
    return;
  end
  source = SrcImpulse;
  fixed_value = -8192;
  foreach (worst[n]) nco_series(fd, worst[n]);
  $fclose(fd);
  source = SrcRandom;
endtask

task automatic run_test(string name);
  case (name)
    "random": test_random();
    "random_init": test_random_init();
    "gaps": test_gaps();
    "overrun": test_overrun();
    "reset": test_reset();
    "fw_traffic": test_fw_traffic();
    "nco_spurs": test_nco_spurs();
    "limits": test_limits();
    "idle": test_idle();
    "nco_phase": test_nco_phase();
    "fresh": test_fresh();
    default: fail($sformatf("no test %s", name));
  endcase
endtask
