// Unit testbench of the NCO and mixer bank against a C model of the mixing formulas.
module tb_zq_nco_mixer;
  import zq_pkg::*;

  import "DPI-C" function void tb_nco_mix(
    input int x,
    input int unsigned phase,
    output int mi,
    output int mq
  );

  localparam int unsigned Latency = ZqMixerLatency;
  localparam int unsigned Lanes = ZqWordLanes;
  localparam int unsigned Tones = ZqTones;
  localparam int unsigned Parts = 8;  // one setting of FREQ and PHASE each
  localparam int unsigned PartCycles = 2500;
  localparam int unsigned SettleCycles = 2;  // idle words after a reset or a new setting
  localparam int unsigned MaxErrors = 10;
  localparam int unsigned SweepSamples = 1 << 20;  // every table point and offset of a quadrant
  localparam logic [ZqPhaseW-1:0] SweepStep = 1 << 10;

  typedef struct {
    zq_word_ctrl_t ctrl;
    zq_mix_word_t  mix;
  } expect_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  zq_adc_word_t word = '0;
  zq_word_ctrl_t ctrl = '0;
  logic [Tones-1:0][ZqPhaseW-1:0] freq = '0;
  logic [Tones-1:0][ZqPhaseW-1:0] phase = '0;
  zq_mix_word_t mix;
  zq_word_ctrl_t ctrl_early_out;
  zq_word_ctrl_t ctrl_out;

  always #1 clk = !clk;

  zq_nco_mixer dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .word_i (word),
      .ctrl_i (ctrl),
      .freq_i (freq),
      .phase_i(phase),
      .mix_o  (mix),
      .ctrl_early_o(ctrl_early_out),
      .ctrl_o (ctrl_out)
  );

  // WINDOW STATE
  int unsigned left;  // samples left in the running window
  int unsigned gap;  // samples before the next window starts
  int unsigned index;  // sample index n in the running window
  bit stopping;  // no new window until the next part
  bit sweep;  // one long window over the whole table, samples at full scale

  expect_t expected[$];
  int unsigned errors, samples, windows, zero_gaps, partial_words, resets;
  int unsigned starts[Lanes];

  function automatic zq_adc_t random_sample();
    unique case ($urandom_range(
        7
    ))
      0: return zq_adc_t'(-(1 << (ZqAdcW - 1)));
      1: return zq_adc_t'((1 << (ZqAdcW - 1)) - 1);
      default: return zq_adc_t'($urandom());
    endcase
  endfunction

  function automatic int unsigned window_length();
    if (sweep) return SweepSamples;
    return ($urandom_range(9) == 0) ? $urandom_range(400, 240) : $urandom_range(60, 5);
  endfunction

  function automatic int unsigned gap_length();
    unique case ($urandom_range(
        5
    ))
      0, 1: return 0;
      2: return $urandom_range(3, 1);
      default: return $urandom_range(40);
    endcase
  endfunction

  // Settings of one part: edge values on some tones, random ones elsewhere.
  function automatic logic [ZqPhaseW-1:0] pick_freq(int unsigned part, int unsigned tone);
    logic [ZqPhaseW-1:0] edges[6] = '{
        32'h0,
        32'hFFFF_FFFF,
        32'h8000_0000,
        32'h4000_0000,
        32'h0000_0400,
        32'h0040_0001
    };
    if (part == 0) return edges[tone%6];
    if ((part + tone) % 5 == 0) return edges[$urandom_range(5)];
    return $urandom();
  endfunction

  function automatic expect_t idle_word();
    expect_t entry;
    entry.ctrl = '0;
    entry.mix  = 'x;
    return entry;
  endfunction

  // One word of stimulus and its expected result.
  task automatic drive_word();
    expect_t entry;
    zq_word_ctrl_t next_ctrl;
    logic [Lanes-1:0] lanes_in;
    int mi, mq;

    next_ctrl = '0;
    next_ctrl.close = ($urandom_range(3) == 0);
    next_ctrl.close_lane = 2'($urandom());
    next_ctrl.boxcar = ZqBoxcarsW'($urandom());
    next_ctrl.last = 1'($urandom());
    next_ctrl.bank = 1'($urandom());
    entry.mix = 'x;

    for (int l = 0; l < Lanes; l++) begin
      word[l] = random_sample();
      if (left == 0 && !stopping) begin
        if (gap == 0) begin
          if (l > 0 && lanes_in[l-1]) zero_gaps++;
          left = window_length();
          index = 0;
          gap = gap_length();
          next_ctrl.start = 1'b1;
          next_ctrl.start_lane = 2'(l);
          starts[l]++;
          windows++;
        end else begin
          gap--;
        end
      end
      lanes_in[l] = (left > 0);
      if (left > 0) begin
        for (int t = 0; t < Tones; t++) begin
          tb_nco_mix(int'(word[l]), phase[t] + index * freq[t], mi, mq);
          entry.mix[t][l].i = ZqMixW'(mi);
          entry.mix[t][l].q = ZqMixW'(mq);
        end
        left--;
        index++;
        samples++;
      end
    end

    if (lanes_in != '0 && lanes_in != '1) partial_words++;
    next_ctrl.lane_valid = lanes_in;
    ctrl = next_ctrl;
    entry.ctrl = next_ctrl;
    expected.push_back(entry);
  endtask

  task automatic check_word();
    expect_t entry;
    entry = expected.pop_front();
    if (ctrl_out !== entry.ctrl) begin
      errors++;
      if (errors <= MaxErrors)
        $display("ctrl out %h, expected %h at %0t", ctrl_out, entry.ctrl, $time);
    end
    // The early control is that of the next word out.
    if (ctrl_early_out !== expected[0].ctrl) begin
      errors++;
      if (errors <= MaxErrors)
        $display("early ctrl out %h, expected %h at %0t", ctrl_early_out, expected[0].ctrl, $time);
    end
    for (int l = 0; l < Lanes; l++) begin
      if (!entry.ctrl.lane_valid[l]) continue;
      for (int t = 0; t < Tones; t++) begin
        if (mix[t][l] !== entry.mix[t][l]) begin
          errors++;
          if (errors <= MaxErrors) begin
            $display("tone %0d lane %0d: mix (%0d, %0d), expected (%0d, %0d) at %0t", t, l,
                     mix[t][l].i, mix[t][l].q, entry.mix[t][l].i, entry.mix[t][l].q, $time);
          end
        end
      end
    end
  endtask

  // Idle words with ctrl 0 fill the pipeline after a reset, as the reset clears it.
  task automatic restart_pipeline();
    expected.delete();
    for (int s = 0; s < Latency; s++) expected.push_back(idle_word());
    left = 0;
    gap  = 0;
  endtask

  task automatic run_cycles(int unsigned cycles);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      check_word();
      drive_word();
    end
  endtask

  // Finish the running window, then idle while the settings change.
  task automatic new_settings(int unsigned part);
    stopping = 1'b1;
    while (left > 0) run_cycles(1);
    run_cycles(Latency);
    for (int t = 0; t < Tones; t++) begin
      freq[t]  = pick_freq(part, t);
      phase[t] = ($urandom_range(3) == 0) ? '0 : $urandom();
    end
    run_cycles(SettleCycles);
    stopping = 1'b0;
    // Every other part starts a window in the first word the new multiples allow.
    gap = (part % 2 == 1) ? 0 : $urandom_range(3);
  endtask

  // One window per tone over all table points and offsets of a quadrant: tones 0 to 3 start at
  // quadrants 0 to 3, tones 4 to 7 half a quadrant later.
  task automatic sweep_table();
    stopping = 1'b1;
    while (left > 0) run_cycles(1);
    run_cycles(Latency);
    for (int t = 0; t < Tones; t++) begin
      freq[t]  = SweepStep;
      phase[t] = ZqPhaseW'(t % 4) << 30 | ZqPhaseW'(t / 4) << 29;
    end
    sweep = 1'b1;
    run_cycles(SettleCycles);
    stopping = 1'b0;
    gap = 0;
    run_cycles(1);
    stopping = 1'b1;
    while (left > 0) run_cycles(1);
    run_cycles(Latency);
    sweep = 1'b0;
  endtask

  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    ctrl  = '0;
    resets++;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    restart_pipeline();
    stopping = 1'b1;
    run_cycles(SettleCycles);
    stopping = 1'b0;
  endtask

  initial begin
    stopping = 1'b1;
    restart_pipeline();
    for (int t = 0; t < Tones; t++) begin
      freq[t]  = pick_freq(0, t);
      phase[t] = $urandom();
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_cycles(SettleCycles);
    stopping = 1'b0;

    for (int part = 0; part < Parts; part++) begin
      if (part > 0) new_settings(part);
      run_cycles(PartCycles / 2);
      if (part == Parts / 2) pulse_reset();
      run_cycles(PartCycles / 2);
    end
    sweep_table();
    stopping = 1'b1;
    run_cycles(Latency + 1);

    $display(
        "%0d windows, %0d samples checked on %0d tones, %0d zero gaps, %0d partial words, %0d resets",
        windows, samples, Tones, zero_gaps, partial_words, resets);
    $display("starts by lane: %0d %0d %0d %0d", starts[0], starts[1], starts[2], starts[3]);
    if (zero_gaps == 0 || partial_words == 0 || starts[0] == 0 || starts[3] == 0 ||
        samples < SweepSamples) begin
      $error("stimulus missed a case it must cover");
    end
    if (errors != 0) $error("%0d mismatches", errors);
    else $display("PASS");
    $finish;
  end

endmodule
