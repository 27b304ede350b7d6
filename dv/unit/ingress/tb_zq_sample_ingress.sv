// Unit testbench of the sample ingress and the integrator against a sample-by-sample window model.
module tb_zq_sample_ingress;

  import zq_pkg::*;

  localparam int CtrlLatency = ZqSampleIngressLatency + ZqMixerLatency;
  localparam int BoxLatency = CtrlLatency + ZqIntegratorLatency;
  localparam int MixRing = 8192;
  localparam int Phases = 40;
  localparam int WrapCycle = 65536;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b0;
  zq_adc_word_t adc = '0;
  logic trig_valid = 1'b0;
  zq_trigger_t trig = '0;
  logic trig_bank = 1'b0;
  logic trig_far = 1'b0;
  logic trig_ready;
  logic [ZqDecimW-1:0] decim = 7'd16;
  logic [ZqBoxcarsW-1:0] boxcars = 11'd20;
  logic [ZqAlignW-1:0] align = '0;
  zq_adc_word_t word;
  zq_word_ctrl_t ctrl;
  logic entry_valid;
  zq_trig_entry_t entry;
  logic entry_ready = 1'b1;
  logic window_busy;
  logic [1:0] window_bank_busy;

  zq_word_ctrl_t ctrl_pipe[ZqMixerLatency];
  zq_mix_word_t mix = '0;
  logic box_valid;
  zq_boxcar_t box;

  always #1 clk = !clk;

  zq_sample_ingress dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .enable_i          (enable),
      .adc_i             (adc),
      .trig_valid_i      (trig_valid),
      .trig_i            (trig),
      .trig_bank_i       (trig_bank),
      .trig_out_of_range_i(trig_far),
      .trig_swap_late_i   (1'b0),
      .trig_ready_o      (trig_ready),
      .decim_i           (decim),
      .boxcars_i         (boxcars),
      .align_i           (align),
      .word_o            (word),
      .ctrl_o            (ctrl),
      .entry_valid_o     (entry_valid),
      .entry_o           (entry),
      .entry_ready_i     (entry_ready),
      .window_busy_o     (window_busy),
      .window_bank_busy_o(window_bank_busy)
  );

  // Mixer stand-in: the control is delayed by the mixer latency and the mixed samples come from
  // the ring, by word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ZqMixerLatency; i++) ctrl_pipe[i] <= '0;
    end else begin
      ctrl_pipe[0] <= ctrl;
      for (int i = 1; i < ZqMixerLatency; i++) ctrl_pipe[i] <= ctrl_pipe[i-1];
    end
  end

  zq_integrator integrator (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .mix_i      (mix),
      .ctrl_early_i(ctrl_pipe[ZqMixerLatency-2]),
      .ctrl_i     (ctrl_pipe[ZqMixerLatency-1]),
      .box_valid_o(box_valid),
      .box_o      (box)
  );

  // MODEL
  // cyc is the number of the next rising edge counted from reset release. Stimulus changes on the
  // falling edge; the model and the checks run on the rising edge.
  typedef struct {
    longint start;
    longint accepted;
    int decim;
    int boxcars;
    bit bank;
  } window_t;

  typedef struct {
    longint cycle;
    int window;
    int boxcar;
  } box_event_t;

  longint cyc = 0;
  longint end_sample = 0;
  window_t windows[$];
  box_event_t boxes[$];
  zq_trig_entry_t entries[$];
  zq_adc_word_t words[$];
  zq_mix_word_t mix_ring[MixRing];
  int window_base = 0;  // index of windows[0] since reset

  int errors = 0;
  int accepted = 0;
  int overruns = 0;
  int window_count = 0;
  int box_count = 0;
  int gap_count[5];
  int start_lane_count[4];
  int d4_lane0 = 0;
  int held_triggers = 0;
  int full_cycles = 0;
  int carry_stamps = 0;
  int resets_mid_window = 0;

  function automatic void error(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cyc, what);
  endfunction

  function automatic void model_reset();
    cyc = 0;
    end_sample = 0;
    windows.delete();
    boxes.delete();
    entries.delete();
    words.delete();
    window_base = 0;
  endfunction

  function automatic zq_word_ctrl_t expected_ctrl(longint word_index, output bit valid_close);
    zq_word_ctrl_t exp;
    exp = '0;
    valid_close = 0;
    foreach (windows[w]) begin
      longint length = longint'(windows[w].decim) * windows[w].boxcars;
      for (int lane = 0; lane < ZqWordLanes; lane++) begin
        longint n = 4 * word_index + lane;
        longint pos = n - windows[w].start;
        if (pos < 0 || pos >= length) continue;
        exp.lane_valid[lane] = 1'b1;
        if (pos == 0) begin
          exp.start = 1'b1;
          exp.start_lane = 2'(lane);
        end
        if (pos % windows[w].decim == windows[w].decim - 1) begin
          exp.close = 1'b1;
          exp.close_lane = 2'(lane);
          exp.boxcar = ZqBoxcarsW'(pos / windows[w].decim);
          exp.last = (pos / windows[w].decim) == windows[w].boxcars - 1;
          exp.bank = windows[w].bank;
          valid_close = 1;
        end
      end
    end
    return exp;
  endfunction

  function automatic zq_box_t [ZqTones-1:0] expected_sum(window_t win, int boxcar);
    zq_box_t [ZqTones-1:0] sum;
    longint first = win.start + longint'(boxcar) * win.decim;
    longint total_i[ZqTones];
    longint total_q[ZqTones];
    foreach (total_i[t]) begin
      total_i[t] = 0;
      total_q[t] = 0;
    end
    for (longint n = first; n < first + win.decim; n++) begin
      for (int t = 0; t < ZqTones; t++) begin
        total_i[t] += longint'(mix_ring[(n/4)%MixRing][t][n%4].i);
        total_q[t] += longint'(mix_ring[(n/4)%MixRing][t][n%4].q);
      end
    end
    for (int t = 0; t < ZqTones; t++) begin
      sum[t].i = ZqBoxW'(total_i[t]);
      sum[t].q = ZqBoxW'(total_q[t]);
    end
    return sum;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      bit expected_ready;
      bit any_busy;
      bit [1:0] bank_busy;

      // Trigger port
      expected_ready = (cyc >= 1) && enable && (entries.size() < ZqTrigQueueDepth);
      if (trig_ready !== expected_ready) begin
        error($sformatf("trig_ready_o %b, expected %b", trig_ready, expected_ready));
      end
      if (cyc >= 1 && enable && !expected_ready) full_cycles++;
      if (trig_valid && !trig_ready && cyc >= 1 && enable) held_triggers++;

      // Entry stream: an entry is out from the cycle after its acceptance.
      if (entry_valid !== (entries.size() > 0)) begin
        error($sformatf("entry_valid_o %b with %0d entries queued", entry_valid, entries.size()));
      end
      if (entry_valid && entry_ready && entries.size() > 0) begin
        if (entry !== entries[0]) begin
          error($sformatf("entry %p, expected %p", entry, entries[0]));
        end
        void'(entries.pop_front());
      end

      // Acceptance
      if (trig_valid && trig_ready) begin
        zq_trig_entry_t exp;
        longint start;
        start = 4 * cyc + longint'(trig.lane) + longint'(align);
        exp.trig = trig;
        exp.timestamp = ZqTimeW'(start);
        exp.overrun = start < end_sample;
        exp.bank = trig_bank;
        exp.out_of_range = trig_far;
        exp.swap_late = 1'b0;
        entries.push_back(exp);
        accepted++;
        if ((4 * (cyc % WrapCycle) + longint'(trig.lane) + longint'(align)) >= 4 * WrapCycle) begin
          carry_stamps++;
        end
        if (exp.overrun) begin
          overruns++;
        end else begin
          window_t win;
          win.start = start;
          win.accepted = cyc;
          win.decim = int'(decim);
          win.boxcars = int'(boxcars);
          win.bank = trig_bank;
          if (window_count > 0 || end_sample > 0) begin
            if (start - end_sample < 4) gap_count[start-end_sample]++;
            else gap_count[4]++;
          end
          start_lane_count[start%4]++;
          if (decim == 7'd4 && start % 4 == 0) d4_lane0++;
          windows.push_back(win);
          for (int k = 0; k < win.boxcars; k++) begin
            box_event_t ev;
            ev.cycle  = (start + longint'(k + 1) * win.decim - 1) / 4 + BoxLatency;
            ev.window = window_base + windows.size() - 1;
            ev.boxcar = k;
            boxes.push_back(ev);
          end
          end_sample = start + longint'(win.decim) * win.boxcars;
          window_count++;
        end
      end

      // Sample words and their control
      words.push_back(adc);
      if (cyc >= ZqSampleIngressLatency) begin
        zq_word_ctrl_t exp;
        bit has_close;
        exp = expected_ctrl(cyc - ZqSampleIngressLatency, has_close);
        if (word !== words[0]) error($sformatf("word %h, expected %h", word, words[0]));
        if (ctrl.lane_valid !== exp.lane_valid || ctrl.start !== exp.start ||
            ctrl.close !== exp.close || (exp.start && ctrl.start_lane !== exp.start_lane) ||
            (exp.close && (ctrl.close_lane !== exp.close_lane || ctrl.boxcar !== exp.boxcar ||
                           ctrl.last !== exp.last || ctrl.bank !== exp.bank))) begin
          error($sformatf(
                "word %0d control %p, expected %p", cyc - ZqSampleIngressLatency, ctrl, exp));
        end
        void'(words.pop_front());
      end

      // Window state: from the cycle after the trigger to the cycle after the last close.
      any_busy  = 0;
      bank_busy = '0;
      foreach (windows[w]) begin
        longint last_word;
        last_word = (windows[w].start + longint'(windows[w].decim) * windows[w].boxcars - 1) / 4;
        if (cyc > windows[w].accepted && cyc <= last_word + ZqSampleIngressLatency) begin
          any_busy = 1;
          bank_busy[windows[w].bank] = 1'b1;
        end
      end
      if (window_busy !== any_busy || window_bank_busy !== bank_busy) begin
        error($sformatf(
              "window busy %b, bank busy %b, expected %b, %b",
              window_busy,
              window_bank_busy,
              any_busy,
              bank_busy
              ));
      end

      // Boxcar sums
      if (box_valid) begin
        if (boxes.size() == 0 || boxes[0].cycle != cyc) begin
          error($sformatf("boxcar %0d out, none expected", box.boxcar));
        end else begin
          window_t win;
          zq_box_t [ZqTones-1:0] sum;
          win = windows[boxes[0].window-window_base];
          sum = expected_sum(win, boxes[0].boxcar);
          if (box.boxcar !== ZqBoxcarsW'(boxes[0].boxcar) ||
              box.last !== (boxes[0].boxcar == win.boxcars - 1) || box.bank !== win.bank ||
              box.sum !== sum) begin
            error($sformatf(
                  "boxcar %0d of window %0d: %p, expected sums %p",
                  boxes[0].boxcar,
                  boxes[0].window,
                  box,
                  sum
                  ));
          end
          void'(boxes.pop_front());
          box_count++;
        end
      end else if (boxes.size() > 0 && boxes[0].cycle <= cyc) begin
        error($sformatf("boxcar %0d of window %0d missing", boxes[0].boxcar, boxes[0].window));
        void'(boxes.pop_front());
      end

      // Drop finished windows
      while (windows.size() > 0 && (windows[0].start +
                                    longint'(windows[0].decim) * windows[0].boxcars) / 4 +
                                    BoxLatency + 2 < cyc &&
             (boxes.size() == 0 || boxes[0].window > window_base)) begin
        void'(windows.pop_front());
        window_base++;
      end
      cyc++;
    end
  end

  // STIMULUS
  function automatic zq_mix_word_t random_mix();
    zq_mix_word_t value;
    for (int t = 0; t < ZqTones; t++) begin
      for (int lane = 0; lane < ZqWordLanes; lane++) begin
        case ($urandom_range(
            0, 19
        ))
          0: value[t][lane].i = 16'sh8000;
          1: value[t][lane].i = 16'sh7fff;
          default: value[t][lane].i = 16'($urandom);
        endcase
        case ($urandom_range(
            0, 19
        ))
          0: value[t][lane].q = 16'sh8000;
          1: value[t][lane].q = 16'sh7fff;
          default: value[t][lane].q = 16'($urandom);
        endcase
      end
    end
    return value;
  endfunction

  // Words and mixed samples are fresh every cycle; the ring holds each word's mixed samples from
  // the cycle the word is sampled until long after its window.
  int backpressure = 0;  // percent of cycles with entry_ready low
  int stall_left = 0;

  // A trigger not offered still has a random lane: the timestamp carry and the OVERRUN compare are
  // checked in every cycle.
  always @(negedge clk) begin
    for (int lane = 0; lane < ZqWordLanes; lane++) adc[lane] = zq_adc_t'($urandom);
    if (!trig_valid) trig.lane = 2'($urandom);
    mix_ring[cyc%MixRing] = random_mix();
    mix = (cyc >= CtrlLatency) ? mix_ring[(cyc-CtrlLatency)%MixRing] : random_mix();
    if (stall_left > 0) begin
      stall_left--;
      entry_ready = 1'b0;
    end else if ($urandom_range(0, 99) < backpressure) begin
      entry_ready = 1'b0;
      if ($urandom_range(0, 49) == 0) stall_left = $urandom_range(5, 40);
    end else begin
      entry_ready = 1'b1;
    end
  end

  task automatic offer(int lane);
    trig_valid = 1'b1;
    trig.lane = 2'(lane);
    trig.tone_mask = 8'($urandom);
    trig.round = 16'($urandom);
    trig.final_round = 1'($urandom);
    trig.prepared = 2'($urandom);
    trig_bank = 1'($urandom);
    trig_far = 1'($urandom);
    do @(posedge clk); while (!(trig_ready && rst_n));
    @(negedge clk);
    trig_valid = 1'b0;
    trig = '0;
    trig_bank = 1'b0;
  endtask

  // Offer a trigger whose window starts gap samples after the previous window's end, or as soon
  // after as the port allows.
  task automatic offer_at_gap(int gap);
    longint target = end_sample + gap - longint'(align);
    if (target < 4 * cyc) target = 4 * cyc + $urandom_range(0, 3);
    while (cyc < target / 4) @(negedge clk);
    offer(int'(target % 4));
  endtask

  // Move the word count to a new high part, keeping the low part, by depositing the counter and
  // its incremented copies. Only while idle: the mixed-sample ring is indexed by the count.
  logic [45:0] jump_high;
  logic [23:0] jump_half_inc;
  logic [45:0] jump_high_inc;
  logic [ZqTimeW-1:0] jump_samples;

  task automatic jump_count(longint high);
    longint next_count;
    next_count = (high << 16) | (cyc & (WrapCycle - 1));
    jump_high = 46'(high);
    jump_half_inc = 24'((high & 64'h7f_ffff) + 1);
    jump_high_inc = 46'(high + 1);
    jump_samples = 64'(4 * next_count);
    force dut.count_hi_q = jump_high;
    force dut.count_half_inc_q = jump_half_inc;
    force dut.count_hi_inc_q = jump_high_inc;
    force dut.check_count_q = jump_samples;
    release dut.count_hi_q;
    release dut.count_half_inc_q;
    release dut.count_hi_inc_q;
    release dut.check_count_q;
    cyc = next_count;
    $display("word count moved to %0d", cyc);
  endtask

  task automatic wait_idle();
    backpressure = 0;
    stall_left   = 0;
    while (window_busy || boxes.size() > 0 || entries.size() > 0) begin
      entry_ready = 1'b1;
      @(negedge clk);
    end
    repeat (3) @(negedge clk);
  endtask

  task automatic set_config(int phase);
    int d;
    int b_min;
    int b_max;
    case ($urandom_range(
        0, 5
    ))
      0: d = 4;
      1: d = 64;
      default: d = $urandom_range(4, 64);
    endcase
    b_min = (ZqWindowMin + d - 1) / d;
    b_max = ZqWindowMax / d;
    if (b_max > 1200) b_max = 1200;
    case ($urandom_range(
        0, 3
    ))
      0: boxcars = ZqBoxcarsW'(b_min);
      1: boxcars = ZqBoxcarsW'(b_max);
      default: boxcars = ZqBoxcarsW'($urandom_range(b_min, b_min + (b_max - b_min) / 4));
    endcase
    decim = ZqDecimW'(d);
    align = ZqAlignW'($urandom_range(0, 31));
    backpressure = (phase % 3 == 0) ? 0 : $urandom_range(10, 95);
    $display("phase %0d: D %0d, B %0d, ALIGN %0d, entry backpressure %0d%%", phase, decim, boxcars,
             align, backpressure);
  endtask

  initial begin
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    enable = 1'b1;

    for (int phase = 0; phase < Phases; phase++) begin
      int triggers;
      triggers = $urandom_range(4, 12);
      enable   = 1'b0;
      wait_idle();
      set_config(phase);
      if ($urandom_range(0, 3) != 0) @(negedge clk);
      enable = 1'b1;
      for (int n = 0; n < triggers; n++) begin
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2, 3: offer_at_gap($urandom_range(0, 3));
          4: offer_at_gap($urandom_range(4, 200));
          5: offer_at_gap(-$urandom_range(1, 40));
          6: begin
            // burst of triggers, most of them overrun
            repeat ($urandom_range(2, 8)) offer($urandom_range(0, 3));
          end
          7: begin
            // enable low for a while with a trigger offered
            fork
              offer($urandom_range(0, 3));
              begin
                enable = 1'b0;
                repeat ($urandom_range(1, 10)) @(negedge clk);
                enable = 1'b1;
              end
            join
          end
          default: begin
            repeat ($urandom_range(0, 300)) @(negedge clk);
            offer($urandom_range(0, 3));
          end
        endcase
      end

      // Reset in mid-window, once in a while
      if (phase % 10 == 9) begin
        offer_at_gap(0);
        repeat ($urandom_range(0, 200)) @(negedge clk);
        if (window_busy) resets_mid_window++;
        rst_n = 1'b0;
        trig_valid = 1'b0;
        @(negedge clk);
        model_reset();
        rst_n = 1'b1;
      end
    end

    // The low word count wraps, once from the count reached and once after a jump that makes the
    // wrap carry across the halves of the high part. A trigger just before a wrap carries.
    for (int jump = 0; jump < 2; jump++) begin
      longint wrap;
      enable = 1'b0;
      wait_idle();
      if (jump == 1) jump_count((longint'(1) << ((ZqTimeW - 2 - 16) / 2)) - 1);
      wrap = (cyc / WrapCycle + 1) * WrapCycle;
      if (wrap - cyc < 400) wrap += WrapCycle;
      align   = 5'd31;
      decim   = 7'd4;
      boxcars = 11'd60;
      enable  = 1'b1;
      while (cyc < wrap - 300) @(negedge clk);
      offer_at_gap(0);
      offer_at_gap(1);
      while (cyc < wrap - 3) @(negedge clk);
      offer(3);
      offer_at_gap(0);
    end
    enable = 1'b0;
    wait_idle();

    $display("triggers %0d, overrun %0d, windows %0d, boxcars %0d", accepted, overruns,
             window_count, box_count);
    $display(
        "gaps 0..3 and over: %0d %0d %0d %0d %0d, start lanes %0d %0d %0d %0d, D=4 lane 0 %0d",
        gap_count[0], gap_count[1], gap_count[2], gap_count[3], gap_count[4], start_lane_count[0],
        start_lane_count[1], start_lane_count[2], start_lane_count[3], d4_lane0);
    $display("held triggers %0d, cycles with the queue full %0d, carried timestamps %0d",
             held_triggers, full_cycles, carry_stamps);
    $display("resets in mid-window %0d", resets_mid_window);
    if (gap_count[0] == 0 || gap_count[1] == 0 || gap_count[2] == 0 || gap_count[3] == 0 ||
        d4_lane0 == 0 || full_cycles == 0 || carry_stamps == 0 || resets_mid_window == 0) begin
      error("a case was not reached");
    end
    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
