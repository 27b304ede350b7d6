  // ENVIRONMENT STATE
  zq_adc_setup_t env_setup;  // set-up in force, as the block accepted it
  bit env_enabled = 0;
  bit env_keep_log = 0;
  bit env_accuracy_on = 1;
  bit flood_active[ZqFeedlines];
  int unsigned env_r_swap = 0;
  int env_refused = 0;  // refusals that CNT_REFUSED counts, as the environment made them
  int env_refused_raw = 0;  // SLVERR answers to raw accesses, which may be counted

  // logs, kept while env_keep_log is set
  env_fb_entry_t env_fb_log[$];
  env_frame_entry_t env_frame_log[$];
  env_trig_entry_t env_trig_log[$];

  // tallies since the last env_reset
  longint unsigned env_fb_records[ZqFeedlines];
  longint unsigned env_status_count[8];
  longint unsigned env_frames = 0;
  longint unsigned env_gap_frames = 0;
  longint unsigned env_gap_rounds = 0;
  longint env_max_window_latency = -1;  // fb cycle - L - p, 35 on every window record
  longint env_max_overrun_latency = -1;  // acceptance to fb cycle of OVERRUN records
  longint unsigned env_accepted[ZqFeedlines];
  longint unsigned env_overruns[ZqFeedlines];
  longint unsigned env_end[ZqFeedlines];  // E of the accepted triggers
  longint unsigned env_classified = 0;
  longint unsigned env_unsaturated = 0;  // classified records with |LLR| under 127
  longint unsigned env_last_acc[ZqFeedlines];

  // bank of each round, keyed by reset, generation and round
  int env_resets = 0;
  bit env_round_bank[longint];
  longint unsigned env_round_bank_cycle[longint];

  // frame being received
  env_frame_entry_t frame_cur;
  int frame_beat = 0;

  // timing of the record matched last
  import "DPI-C" function int zqma_last_timing(
    output int overrun,
    output longint unsigned accepted,
    output longint unsigned last_cycle,
    output int position
  );

  // TRIGGER READY
  // The expander's room rule gives ready exactly while the block is enabled.
  // Around a CTRL or SWAP write, which can lower it for other reasons, only a
  // ready without room is an error.
  function automatic void check_ready(input int f, input longint unsigned c);
    bit room, strict;
    strict = env_enabled && ctrl_busy == 0 && c >= 1;
    room = zqma_room_seen(f, int'(trig_ready[f]), int'(strict)) != 0;
    if (trig_ready[f] && !room)
      env_fail($sformatf("trig_ready_o[%0d] high in cycle %0d with an expander queue full", f, c));
    if (!trig_ready[f] && room && strict) begin
      if (ready_held_off == 0)
        env_fail($sformatf("trig_ready_o[%0d] low in cycle %0d with room in the expander", f, c));
      ready_held_off++;
    end
  endfunction

  // TRIGGER ACCEPTANCE
  function automatic void on_accept(input int f, input longint unsigned c, input zq_trigger_t t);
    int overrun;
    env_trig_entry_t entry;
    overrun = zqma_trigger(f, c, int'(t.lane), int'(t.tone_mask), int'(t.round),
                           int'(t.final_round), int'(t.prepared));
    env_accepted[f]++;
    env_last_acc[f] = c;
    entry.f = f;
    entry.cycle = c;
    entry.trig = t;
    entry.s = 4 * c + longint'(t.lane) + longint'(env_setup.align[f]);
    entry.overrun = overrun != 0;
    if (overrun != 0) env_overruns[f]++;
    else env_end[f] = entry.s + longint'(env_window_len(f));
    if (env_keep_log) env_trig_log.push_back(entry);
  endfunction

  // FEEDBACK RECORDS
  function automatic void on_feedback(input int f, input longint unsigned c,
                                      input zq_feedback_t rec);
    int count;
    int overrun, position;
    longint unsigned accepted, last_cycle;
    env_fb_entry_t entry;
    count = zqma_feedback(f, c, int'(rec.valid), int'(rec.channel), int'(rec.qubit),
                          int'(rec.round), rec.shot, rec.timestamp, int'(rec.status),
                          int'(rec.llr), int'(rec.hard), int'(rec.leak), int'(rec.erasure),
                          int'(rec.bank));
    model_errors(count, $sformatf("fb_o[%0d]", f));
    if (!rec.valid) return;
    if (int'(rec.channel) / ZqTones != f)
      env_fail($sformatf("fb_o[%0d] carries channel %0d", f, rec.channel));
    env_fb_records[f]++;
    env_status_count[rec.status]++;
    if (!rec.erasure) begin
      env_classified++;
      if (rec.llr != ZqLlrMax && rec.llr != ZqLlrMin) env_unsaturated++;
    end
    stats_on_record(f, rec);
    check_round_bank(f, c, rec);
    if (zqma_last_timing(overrun, accepted, last_cycle, position) == 0) begin
      if (overrun != 0) begin
        if (longint'(c - accepted) > env_max_overrun_latency)
          env_max_overrun_latency = longint'(c - accepted);
      end else if (longint'(c - last_cycle) - position > env_max_window_latency) begin
        env_max_window_latency = longint'(c - last_cycle) - position;
      end
    end
    if (env_keep_log) begin
      entry.f = f;
      entry.cycle = c;
      entry.rec = rec;
      env_fb_log.push_back(entry);
    end
  endfunction

  // ONE BANK PER ROUND
  // Every NORMAL or EXTRA record of one round carries the bank of the first
  // one seen. Rounds are told apart by reset and by the generation the model
  // tagged the record in, because a resynchronisation can bring a round
  // number back. The model checks the bank of every other record.
  function automatic void check_round_bank(input int f, input longint unsigned c,
                                           input zq_feedback_t rec);
    int generation, bank_open;
    longint key;
    if (rec.status != ZqStNormal && rec.status != ZqStExtra) return;
    generation = zqma_last_generation(bank_open);
    if (generation < 0) begin
      env_fail($sformatf("ONE BANK PER ROUND: fb_o[%0d] round %0d channel %0d matches no model record, its generation is unknown",
                         f, rec.round, rec.channel));
      return;
    end
    key = (longint'(env_resets) << 28) | (longint'(generation) << 16) | longint'(rec.round);
    if (!env_round_bank.exists(key)) begin
      env_round_bank[key] = rec.bank;
      env_round_bank_cycle[key] = c;
    end else if (env_round_bank[key] != rec.bank) begin
      env_fail($sformatf("ONE BANK PER ROUND: fb_o[%0d] round %0d (generation %0d) channel %0d status %0d on bank %0d, the round's first record (cycle %0d) on bank %0d",
                         f, rec.round, generation, rec.channel, rec.status, rec.bank,
                         env_round_bank_cycle[key], env_round_bank[key]));
    end
  endfunction

  // DETECTOR FRAMES
  function automatic void on_beat(input longint unsigned c, input logic [63:0] tdata,
                                  input bit tlast);
    zq_header_t header;
    model_errors(zqma_beat(c, tdata, int'(tlast)), "m_axis_det");
    if (frame_beat == 0) begin
      header = tdata[31:0];
      frame_cur.kind = int'(header.kind);
      frame_cur.round = header.round;
      frame_cur.count = int'(header.count);
      frame_cur.last = header.kind == ZqFrameGap ? tdata[47:32] : header.round;
      frame_cur.rounds = header.kind == ZqFrameGap ? int'(tdata[63:48]) : 1;
      frame_cur.entries.delete();
      if (header.kind != ZqFrameGap) begin
        frame_cur.entries.push_back(tdata[47:32]);
        frame_cur.entries.push_back(tdata[63:48]);
      end
    end else begin
      for (int k = 0; k < 4; k++) frame_cur.entries.push_back(tdata[16*k+:16]);
    end
    frame_beat++;
    if (tlast || frame_cur.kind == ZqFrameGap) begin
      frame_cur.cycle = c;
      if (frame_cur.kind == ZqFrameGap) begin
        env_gap_frames++;
        env_gap_rounds += longint'(frame_cur.rounds);
      end else begin
        env_frames++;
      end
      if (env_keep_log) env_frame_log.push_back(frame_cur);
      frame_beat = 0;
    end
  endfunction

  // SET-UP
  function automatic logic [31:0] env_map_word(input bit role, input int index, input int qubit);
    zq_map_entry_t entry;
    entry = '0;
    entry.enable = 1'b1;
    entry.role = zq_role_e'(role);
    entry.index = 8'(index);
    entry.qubit = 8'(qubit);
    return entry;
  endfunction

  // All 32 tones mapped: checks on channels 0 to 23, data on 24 to 31.
  function automatic zq_adc_setup_t env_default_setup();
    zq_adc_setup_t setup;
    setup.seed = 64'($urandom);
    for (int f = 0; f < ZqFeedlines; f++) begin
      setup.decim[f] = 4;
      setup.boxcars[f] = 60;
      setup.align[f] = 0;
      setup.kernel_len[0][f] = 1;
      setup.kernel_len[1][f] = 1;
    end
    for (int c = 0; c < Channels; c++) begin
      // tones between 10 and 200 MHz of a 2.4 GS/s stream
      setup.freq[c] = 32'($urandom_range(320_000_000, 18_000_000));
      setup.phase[c] = $urandom;
      setup.map[c] = c < 24 ? env_map_word(ZqRoleCheck, c, c) : env_map_word(ZqRoleData, c - 24, c);
      setup.out_shift[0][c] = -1;
      setup.out_shift[1][c] = -1;
    end
    setup.nstates = 0;
    setup.cond_max = 10.0;
    setup.kernel_mode = 0;
    setup.same_banks = 0;
    setup.gain = 0.5;
    setup.noise = 20.0;
    setup.timeout = 4096;
    setup.depth = 16;
    setup.round_start = '0;
    setup.enable = 1;
    return setup;
  endfunction

  function automatic int env_window_len(input int f);
    return env_setup.decim[f] * env_setup.boxcars[f];
  endfunction

  // Output shift that brings a window of W samples to the mixture's scale with taps near 2^14.
  function automatic int fitting_shift(input int f);
    int w;
    int s;
    w = env_window_len(f);
    s = $clog2(16384 * w) - 3;
    return s < 0 ? 0 : (s > 47 ? 47 : s);
  endfunction

  function automatic int tap_value(input int f, input int bank, input int shift, input real scale);
    real v;
    v = (2.0 ** (shift + 2)) / real'(env_window_len(f)) * scale;
    if (bank == 1 && !env_setup.same_banks) v = v * 15.0 / 16.0;
    if (v > 32767.0) v = 32767.0;
    return int'(v);
  endfunction

  // REGISTER ACCESS
  task automatic ctrl_write(input logic [15:0] addr, input logic [31:0] data,
                            output logic [1:0] resp, input logic [3:0] strb = 4'hf);
    /* verilator no_inline_task */
    ctrl_busy++;
    u_axil.write(addr, data, resp, strb);
    ctrl_busy--;
  endtask

  task automatic env_axil_write(input logic [15:0] addr, input logic [31:0] data,
                                output logic [1:0] resp, input logic [3:0] strb = 4'hf);
    /* verilator no_inline_task */
    if (addr == ZqRegCtrl || addr == ZqRegSwap) ctrl_write(addr, data, resp, strb);
    else u_axil.write(addr, data, resp, strb);
    if (resp != ZqRespOkay) env_refused_raw++;
  endtask

  task automatic env_axil_read(input logic [15:0] addr, output logic [31:0] data,
                               output logic [1:0] resp);
    /* verilator no_inline_task */
    u_axil.read(addr, data, resp);
    if (resp != ZqRespOkay) env_refused_raw++;
  endtask

  task automatic env_write_ok(input logic [15:0] addr, input logic [31:0] data);
    /* verilator no_inline_task */
    logic [1:0] resp;
    u_axil.write(addr, data, resp);
    if (resp != ZqRespOkay) env_fail($sformatf("write 0x%04h <= 0x%08h refused", addr, data));
  endtask

  task automatic env_read_ok(input logic [15:0] addr, output logic [31:0] data);
    /* verilator no_inline_task */
    logic [1:0] resp;
    u_axil.read(addr, data, resp);
    if (resp != ZqRespOkay) env_fail($sformatf("read 0x%04h refused", addr));
  endtask

  // A refusal by the range rules must match the model; a refusal the model
  // does not explain is one of the block's state and is counted.
  task automatic env_checked_write(input logic [15:0] addr, input logic [31:0] data,
                                   input int model_refuses, output logic [1:0] resp);
    /* verilator no_inline_task */
    u_axil.write(addr, data, resp);
    if (model_refuses != 0 && resp == ZqRespOkay)
      env_fail($sformatf("write 0x%04h <= 0x%08h accepted, the range rules refuse it", addr, data));
    if (model_refuses == 0 && resp != ZqRespOkay) env_refused++;
  endtask

  task automatic env_set_feedline(input int f, input int d, input int b, input int align,
                                  output logic [1:0] resp);
    /* verilator no_inline_task */
    logic [31:0] word;
    int refuse;
    word = 32'(d) | (32'(b) << 8) | (32'(align) << 24);
    refuse = (d < 4 || d > 64 || b < 1 || d * b < 240 || d * b > 4800 ||
              (d * b + 3) / 4 + 64 > int'(env_setup.timeout)) ? 1 : 0;
    env_checked_write(ZqRegFeedlineBase + 16'(4 * f), word, refuse, resp);
    if (resp == ZqRespOkay) begin
      if (zqma_write_feedline(f, word) != 0) env_fail("model refuses an accepted FEEDLINE write");
      env_setup.decim[f] = d;
      env_setup.boxcars[f] = b;
      env_setup.align[f] = align;
    end
  endtask

  task automatic env_set_static(input int unsigned timeout, input int unsigned depth,
                                input logic [15:0] round_start, output logic [1:0] resp);
    /* verilator no_inline_task */
    logic [1:0] r;
    int longest;
    longest = 0;
    for (int f = 0; f < ZqFeedlines; f++)
      if (env_window_len(f) > longest) longest = env_window_len(f);
    env_checked_write(ZqRegTimeout, timeout,
                      (timeout == 0 || timeout > 24'hffffff || timeout < (longest + 3) / 4 + 64) ?
                      1 : 0, r);
    resp = r;
    if (r == ZqRespOkay) begin
      void'(zqma_write_timeout(timeout));
      env_setup.timeout = timeout;
    end
    env_checked_write(ZqRegDepth, depth, (depth < 1 || depth > 16) ? 1 : 0, r);
    if (r != ZqRespOkay) resp = r;
    else begin
      void'(zqma_write_depth(depth));
      env_setup.depth = depth;
    end
    env_checked_write(ZqRegRoundStart, 32'(round_start), 0, r);
    if (r != ZqRespOkay) resp = r;
    else begin
      zqma_write_round_start(32'(round_start));
      env_setup.round_start = round_start;
    end
  endtask

  task automatic env_set_map(input int channel, input logic [31:0] word, output logic [1:0] resp);
    /* verilator no_inline_task */
    int collides;
    collides = zqma_map_collides(channel, word);
    u_axil.write(ZqRegMapBase + 16'(4 * channel), word, resp);
    if (resp != ZqRespOkay && collides == 0) env_refused++;
    if (resp == ZqRespOkay) begin
      if (zqma_write_map(channel, word) != 0)
        env_fail($sformatf("CHANNEL_MAP[%0d] <= 0x%08h accepted, the index is in use", channel,
                           word));
      env_setup.map[channel] = word;
    end
  endtask

  // PARAMETER BANKS
  int env_fit_scale_percent = 0;  // channels whose LLR scale is refitted, see fit_llr_scale

  // An LLR scale that puts the LLR at the state means near 15 nat, times a
  // factor from 0.15 to 1.5, so that most LLRs stay short of saturation. The
  // generator's own scales saturate most records of well separated states.
  function automatic void fit_llr_scale(ref int unsigned words[12]);
    real widest, llr, factor;
    int scale, used;
    words[3][29:20] = 10'd256;
    used = words[2][21] ? 3 : 2;
    widest = 1.0;
    for (int s = 0; s < used; s++) begin
      llr = zqm_llr_double(words, int'($signed(words[4*s][15:0])), int'($signed(words[4*s][31:16])));
      if (llr < 0.0) llr = -llr;
      if (llr > widest) widest = llr;
    end
    factor = 0.15 + 1.35 * real'($urandom_range(1000, 0)) / 1000.0;
    scale = int'(256.0 * 120.0 * factor / widest);
    if (scale < 1) scale = 1;
    if (scale > 1023) scale = 1023;
    words[3][29:20] = 10'(scale);
  endfunction

  // Mixtures of one bank from the generator; the generator's traces then follow them.
  task automatic load_mixtures(input longint unsigned seed);
    /* verilator no_inline_task */
    int unsigned words[12];
    int ns;
    real cond;
    for (int c = 0; c < Channels; c++) begin
      ns = env_setup.nstates == 0 ? int'($urandom_range(3, 2)) : env_setup.nstates;
      cond = 1.0 + (env_setup.cond_max - 1.0) * real'($urandom_range(1000, 0)) / 1000.0;
      void'(zqm_gen_channel(seed, c, ns, cond, words));
      if ($urandom_range(99, 0) < env_fit_scale_percent) fit_llr_scale(words);
      for (int s = 0; s < ZqStates; s++)
        for (int w = 0; w < 4; w++) begin
          env_write_ok(ZqRegParamBase + 16'(64 * c + 16 * s + 4 * w), words[4*s+w]);
          zqma_write_param(c, s, w, words[4*s+w]);
        end
    end
  endtask

  // K, shifts and taps of one bank into the shadow bank.
  task automatic load_kernels(input int bank, input real scale);
    /* verilator no_inline_task */
    int shift;
    int wi, wq;
    for (int f = 0; f < ZqFeedlines; f++) begin
      env_write_ok(ZqRegKernelLenBase + 16'(4 * f), 32'(env_setup.kernel_len[bank][f]));
      void'(zqma_write_kernel_len(f, env_setup.kernel_len[bank][f]));
      for (int t = 0; t < ZqTones; t++) begin
        shift = env_setup.out_shift[bank][8*f+t] < 0 ? fitting_shift(f) :
            env_setup.out_shift[bank][8*f+t];
        env_write_ok(ZqRegOutShiftBase + 16'(4 * (8 * f + t)), 32'(shift));
        void'(zqma_write_out_shift(8 * f + t, shift));
        for (int k = 0; k < env_setup.kernel_len[bank][f]; k++) begin
          wi = tap_value(f, bank, shift, scale);
          wq = 0;
          if (env_setup.kernel_mode == 1) begin
            wi = wi + int'($urandom_range(wi / 4, 0)) - wi / 8;
            wq = int'($urandom_range(wi / 8, 0)) - wi / 16;
          end
          env_write_ok(ZqRegKernelSelect, 32'(k) | (32'(t) << 8) | (32'(f) << 12));
          env_write_ok(ZqRegKernelData, {16'(wq), 16'(wi)});
          zqma_write_tap(f, k, t, {16'(wq), 16'(wi)});
        end
      end
    end
  endtask

  task automatic load_bank(input int bank, input longint unsigned seed, input real scale);
    /* verilator no_inline_task */
    load_mixtures(seed);
    load_kernels(bank, scale);
  endtask

  // New mixtures and taps into the shadow bank, once no swap is pending.
  task automatic env_load_shadow(input longint unsigned seed);
    /* verilator no_inline_task */
    int saved;
    env_wait_swap_done(200_000);
    saved = u_axil.max_delay;
    u_axil.max_delay = 0;
    load_bank(1 - zqma_active_bank(), seed, 0.8 + real'($urandom_range(400, 0)) / 1000.0);
    u_axil.max_delay = saved;
  endtask

  function automatic int env_active_bank();
    return zqma_active_bank();
  endfunction

  // SWAP
  task automatic env_swap(output bit ok);
    /* verilator no_inline_task */
    logic [1:0] resp;
    logic [31:0] value;
    // The inner fork is isolated, so that wait fork waits for the watcher alone. A
    // non-blocking assignment of an out-of-line task is a child process of the caller in
    // the coverage build, so disable fork here would kill the master's last b_ready <= 0.
    fork
      begin
        fork
          begin
            @(u_axil.write_accepted);
            zqma_swap_write(u_axil.accept_cycle);
          end
        join_none
        ctrl_write(ZqRegSwap, 32'd1, resp);
        wait fork;
      end
    join
    ok = resp == ZqRespOkay;
    if (ok) model_errors(zqma_swap_response(u_axil.response_cycle), "SWAP response");
    if (!ok) begin
      zqma_swap_refused();
      env_refused++;
      return;
    end
    env_read_ok(ZqRegRSwap, value);
    env_r_swap = value[15:0];
    model_errors(zqma_swap_resolve(value[15:0], u_axil.response_cycle), "R_SWAP");
  endtask

  function automatic int unsigned env_last_r_swap();
    return env_r_swap;
  endfunction

  // The model takes SWAP_PENDING as the state of the cycle the answer arrives,
  // which is no earlier than the state the register file sampled.
  task automatic env_read_status(output logic [31:0] status);
    /* verilator no_inline_task */
    env_read_ok(ZqRegStatus, status);
    model_errors(zqma_swap_seen(cycle, int'(status[2])), "STATUS");
  endtask

  task automatic env_wait_swap_done(input int max_cycles);
    /* verilator no_inline_task */
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    if (!zqma_swap_pending()) return;
    do begin
      env_read_status(status);
      if (status[2] && cycle - start > longint'(max_cycles)) begin
        env_fail($sformatf("swap still pending after %0d cycles", max_cycles));
        return;
      end
    end while (status[2]);
  endtask

  // CONTROL
  task automatic env_enable(input bit on);
    /* verilator no_inline_task */
    logic [1:0] resp;
    if (on) may_accept = 1;
    ctrl_write(ZqRegCtrl, 32'(on), resp);
    if (on && resp == ZqRespOkay) begin
      if (!zqma_enable_allowed()) env_fail("ENABLE accepted with a map the rules refuse");
      env_enabled = 1;
    end else if (on) begin
      if (zqma_enable_allowed()) env_fail("ENABLE refused with a complete map");
      may_accept = env_enabled;
    end else begin
      env_enabled = 0;
      may_accept = 0;
    end
    zqma_enable(int'(env_enabled));
  endtask

  function automatic void env_note_restart();
    zqma_restart();
    foreach (flood_active[f]) flood_active[f] = 0;
  endfunction

  task automatic env_restart();
    /* verilator no_inline_task */
    logic [1:0] resp;
    ctrl_write(ZqRegCtrl, 32'h2 | 32'(env_enabled), resp);
    if (resp == ZqRespOkay) env_note_restart();
    else env_refused++;
  endtask

  task automatic env_clear_counters();
    /* verilator no_inline_task */
    logic [1:0] resp;
    ctrl_write(ZqRegCtrl, 32'h4 | 32'(env_enabled), resp);
    if (resp == ZqRespOkay) zqma_clear_counters();
    else env_fail("CLEAR_COUNTERS refused");
    env_refused = 0;
    env_refused_raw = 0;
  endtask

  task automatic env_set_tready(input sink_mode_e mode, input int a = 0, input int b = 0);
    /* verilator no_inline_task */
    u_sink.set_mode(mode);
    if (mode == SinkRandom) u_sink.ready_percent = a;
    if (mode == SinkBursts) begin
      u_sink.max_on = a < 1 ? 1 : a;
      u_sink.max_off = b < 1 ? 1 : b;
    end
    if (mode == SinkStall) u_sink.stall_cycles = a < 1 ? 1 : a;
  endtask

  // RESET AND CONFIGURATION
  function automatic void clear_tallies();
    env_fb_log.delete();
    env_frame_log.delete();
    env_trig_log.delete();
    foreach (env_fb_records[f]) begin
      env_fb_records[f] = 0;
      env_accepted[f] = 0;
      env_overruns[f] = 0;
      env_end[f] = 0;
      env_last_acc[f] = 0;
    end
    foreach (env_status_count[s]) env_status_count[s] = 0;
    foreach (env_merge_queue[f]) env_merge_queue[f].delete();
    env_frames = 0;
    env_gap_frames = 0;
    env_gap_rounds = 0;
    env_classified = 0;
    env_unsaturated = 0;
    env_max_window_latency = -1;
    env_max_overrun_latency = -1;
    env_refused = 0;
    env_refused_raw = 0;
    frame_beat = 0;
  endfunction

  task automatic env_reset(input int cycles);
    model_on = 0;
    @(negedge clk);
    rst_n = 1'b0;
    foreach (trig_queue[f]) begin
      trig_queue[f].delete();
      flood_left[f] = 0;
      flood_active[f] = 0;
      fill_on[f] = 0;
    end
    trig_valid = '0;
    may_accept = 0;
    env_enabled = 0;
    repeat (cycles < 2 ? 2 : cycles) @(negedge clk);
    env_resets++;
    zqma_reset();
    zqs_set_channels(Channels);
    zqs_reset();
    clear_tallies();
    env_setup = env_default_setup();
    for (int c = 0; c < Channels; c++) begin
      env_setup.map[c] = '0;
      env_setup.freq[c] = 0;
      env_setup.phase[c] = 0;
    end
    env_setup.timeout = ZqTimeoutReset;
    env_setup.enable = 0;
    model_on = 1;
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // Firmware set-up from reset: static registers, the map, both banks (the
  // first through a swap), the restart unless told otherwise, and ENABLE.
  // Bank 1 is active after it.
  task automatic env_configure(input zq_adc_setup_t setup, input bit restart = 1);
    /* verilator no_inline_task */
    logic [1:0] resp;
    bit ok;
    int saved;
    longint unsigned seed_other;
    saved = u_axil.max_delay;
    u_axil.max_delay = 0;
    env_setup.seed = setup.seed;
    env_setup.nstates = setup.nstates;
    env_setup.cond_max = setup.cond_max;
    env_setup.kernel_len = setup.kernel_len;
    env_setup.out_shift = setup.out_shift;
    env_setup.kernel_mode = setup.kernel_mode;
    env_setup.same_banks = setup.same_banks;
    env_setup.gain = setup.gain;
    env_setup.noise = setup.noise;
    zqma_gen_noise(setup.seed, setup.gain, setup.noise);

    // static registers, TIMEOUT at its reset value while the windows change
    for (int f = 0; f < ZqFeedlines; f++) begin
      env_set_feedline(f, setup.decim[f], setup.boxcars[f], setup.align[f], resp);
      if (resp != ZqRespOkay) env_fail($sformatf("FEEDLINE[%0d] refused in the set-up", f));
    end
    env_set_static(setup.timeout, setup.depth, setup.round_start, resp);
    if (resp != ZqRespOkay) env_fail("static registers refused in the set-up");
    for (int c = 0; c < Channels; c++) begin
      env_write_ok(ZqRegFreqBase + 16'(4 * c), setup.freq[c]);
      zqma_write_freq(c, setup.freq[c]);
      env_write_ok(ZqRegPhaseBase + 16'(4 * c), setup.phase[c]);
      zqma_write_phase(c, setup.phase[c]);
      env_setup.freq[c] = setup.freq[c];
      env_setup.phase[c] = setup.phase[c];
    end
    for (int c = 0; c < Channels; c++) env_set_map(c, '0, resp);
    for (int c = 0; c < Channels; c++) begin
      env_set_map(c, setup.map[c], resp);
      if (resp != ZqRespOkay) env_fail($sformatf("CHANNEL_MAP[%0d] refused in the set-up", c));
    end

    // the bank the swap activates, then the other one
    seed_other = setup.same_banks ? setup.seed : setup.seed ^ 64'h5bd1e995;
    load_bank(1 - zqma_active_bank(), seed_other, 1.0);
    env_swap(ok);
    if (!ok) env_fail("swap refused in the set-up");
    env_wait_swap_done(10_000);
    load_bank(1 - zqma_active_bank(), setup.seed, 1.0);

    // restart, then enable
    if (restart) begin
      ctrl_write(ZqRegCtrl, 32'h2, resp);
      if (resp != ZqRespOkay) env_fail("RESTART refused in the set-up");
      else env_note_restart();
    end
    if (setup.enable) env_enable(1);
    env_setup.enable = setup.enable;
    u_axil.max_delay = saved;
  endtask

  // TRIGGERS
  // Queued on feedline f, offered from cycle at (or the next cycle) until accepted.
  task automatic env_trigger(input int f, input int lane, input int mask, input int round,
                             input bit final_round, input int prepared,
                             input longint unsigned at_cycle = 0);
    /* verilator no_inline_task */
    env_pending_t p;
    p.trig = '0;
    p.trig.lane = 2'(lane);
    p.trig.tone_mask = 8'(mask);
    p.trig.round = 16'(round);
    p.trig.final_round = final_round;
    p.trig.prepared = 2'(prepared);
    p.at = at_cycle;
    trig_queue[f].push_back(p);
  endtask

  // trig_valid held for a number of cycles with the same fields; every acceptance is a trigger.
  function automatic void env_flood(input int f, input int cycles, input int lane, input int mask,
                                    input int round, input bit final_round, input int prepared);
    flood_trig[f] = '0;
    flood_trig[f].lane = 2'(lane);
    flood_trig[f].tone_mask = 8'(mask);
    flood_trig[f].round = 16'(round);
    flood_trig[f].final_round = final_round;
    flood_trig[f].prepared = 2'(prepared);
    flood_left[f] = cycles;
  endfunction

  function automatic int env_queued(input int f);
    return trig_queue[f].size() + (flood_left[f] > 0 ? 1 : 0);
  endfunction

  task automatic env_wait_accepted(input int f);
    /* verilator no_inline_task */
    bit busy;
    do begin
      @(posedge clk);
      busy = 0;
      for (int k = 0; k < ZqFeedlines; k++)
        if ((f < 0 || f == k) && env_queued(k) != 0) busy = 1;
    end while (busy);
  endtask

  function automatic longint unsigned env_last_accept(input int f);
    return env_last_acc[f];
  endfunction

  // E counting the accepted triggers and the queued ones with a cycle given.
  function automatic longint unsigned env_window_end(input int f);
    longint unsigned e;
    longint unsigned s;
    e = env_end[f];
    for (int k = 0; k < trig_queue[f].size(); k++) begin
      if (trig_queue[f][k].at == 0) continue;
      s = 4 * trig_queue[f][k].at + longint'(trig_queue[f][k].trig.lane) +
          longint'(env_setup.align[f]);
      if (s >= e) e = s + longint'(env_window_len(f));
    end
    return e;
  endfunction

  // DRAIN AND END OF TEST
  task automatic env_wait_drained(input int max_cycles);
    /* verilator no_inline_task */
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    forever begin
      env_read_status(status);
      if (status[1] && zqma_outstanding() == 0 && zqma_frames_left() == 0 && !det_req.tvalid) break;
      if (cycle - start > longint'(max_cycles)) begin
        env_fail($sformatf("not drained after %0d cycles: STATUS 0x%08h, %0d records and %0d rounds awaited",
                           max_cycles, status, zqma_outstanding(), zqma_frames_left()));
        break;
      end
      repeat (16) @(posedge clk);
    end
  endtask

  function automatic string counter_name(input int index);
    string names[$] = '{"DUPLICATE", "LATE", "OUT_OF_RANGE", "UNMAPPED", "EXTRA", "OVERRUN",
                        "TIMEOUT", "LEAK", "RESYNC", "SKIPPED_ROUNDS", "FRAMES", "GAP_FRAMES",
                        "DROPPED_ROUNDS", "DISCARDED", "REFUSED", "SWAPS", "STAT_OVERFLOW",
                        "STAT_SKIPPED"};
    return (index < names.size()) ? names[index] : $sformatf("%0d", index);
  endfunction

  // Counters at a quiet point. CNT_REFUSED lies between the refusals the
  // environment made and those plus every refused raw access.
  task automatic env_check_counters();
    /* verilator no_inline_task */
    logic [31:0] value;
    longint lo, hi;
    int seen;
    for (int index = 0; index < ZqCounters; index++) begin
      env_read_ok(ZqRegCounterBase + 16'(4 * index), value);
      if (index >= ZqCntStatOverflow) begin
        if (zqs_counter_check(index - ZqCntStatOverflow, value) != 0)
          env_fail($sformatf("counter %s is %0d, model %0d to %0d", counter_name(index), value,
                             zqs_counter_lo(index - ZqCntStatOverflow),
                             zqs_counter_hi(index - ZqCntStatOverflow)));
        continue;
      end
      if (index == ZqCntRefused) begin
        if (int'(value) < env_refused || int'(value) > env_refused + env_refused_raw)
          env_fail($sformatf("counter REFUSED is %0d, the environment made %0d to %0d refusals",
                             value, env_refused, env_refused + env_refused_raw));
        continue;
      end
      seen = zqma_counter_seen(index, longint'(value));
      lo = zqma_counter(index, hi);
      if (seen != 0)
        env_fail($sformatf("counter %s is %0d, model %0d%s", counter_name(index), value, lo,
                           hi != lo ? $sformatf(" to %0d", hi) : ""));
    end
  endtask

  // End of a run: counters when drained, and every record and round the model awaits.
  task automatic env_check_run();
    /* verilator no_inline_task */
    logic [31:0] status;
    logic [31:0] value;
    if (rst_n) begin
      env_read_status(status);
      if (status[1] && zqma_outstanding() == 0) begin
        env_check_counters();
        env_read_ok(RegOutOfStep, value);
        model_errors(zqma_out_of_step_read(u_axil.read_accept_cycle, value), "OUT_OF_STEP");
      end else begin
        $display("env_check_run: block not drained, counters not compared");
      end
    end
    model_errors(zqma_check_run(), "end of run");
  endtask

  task automatic env_finish();
    /* verilator no_inline_task */
    int total;
    int model_total;
    env_check_run();
    zqma_summary();
    total = int'(errors + u_axil.errors + u_sink.errors);
    // Errors of the models' own checks, those of calls that return none included
    model_total = zqma_errors() + zqs_errors();
    if (model_total != 0)
      $display("reference models: %0d errors of their own checks, last: %s", model_total,
               zqma_errors() != 0 ? zqma_last_error() : zqs_last_error());
    $display("test %s: %0d records (%0d %0d %0d %0d by feedline), %0d frames, %0d gap frames, %0d cycles, %0d errors",
             test_name, env_fb_records[0] + env_fb_records[1] + env_fb_records[2] +
             env_fb_records[3], env_fb_records[0], env_fb_records[1], env_fb_records[2],
             env_fb_records[3], env_frames, env_gap_frames, total_cycles, total);
    $display("window record latency %0d, OVERRUN record latency at most %0d",
             env_max_window_latency, env_max_overrun_latency);
    $display("%0d classified records, %0d of them with an LLR short of saturation",
             env_classified, env_unsaturated);
    if (ready_held_off != 0)
      $display("trig_ready_o low with room in the expander in %0d cycles", ready_held_off);
    if (total == 0 && model_total == 0) $display("PASS %s", test_name);
    else $fatal(1, "FAIL %s: %0d errors, %0d in the models", test_name, total, model_total);
  endtask

  // CALIBRATION STATISTICS
  // Each feedback record waits here for its lane's turn in the merge, which
  // the model gives, and the statistics model takes it in the cycle it leaves
  // the merge. Settings change only while no record is between the lanes and
  // the statistics.
  int unsigned stats_words[StatsMomentWords];
  env_merge_entry_t env_merge_queue[ZqFeedlines][$];

  function automatic void stats_on_record(input int f, input zq_feedback_t rec);
    env_merge_entry_t entry;
    int channel, bank;
    entry.rec = rec;
    entry.known = zqma_last_record(channel, entry.i, entry.q, entry.prepared, bank) == 0;
    env_merge_queue[f].push_back(entry);
  endfunction

  function automatic void stats_on_merge(input longint unsigned c);
    env_merge_entry_t entry;
    int f;
    f = zqma_merge_leaving();
    if (f < 0) return;
    if (env_merge_queue[f].size() == 0) begin
      env_fail($sformatf("merge: the model lets a record of lane %0d leave, none is waiting", f));
      return;
    end
    entry = env_merge_queue[f].pop_front();
    if (!entry.known) return;
    zqs_record(c, int'(entry.rec.channel), entry.i, entry.q, entry.prepared,
               int'(entry.rec.status), int'(entry.rec.round), int'(entry.rec.llr),
               int'(entry.rec.hard), int'(entry.rec.leak), int'(entry.rec.erasure),
               int'(entry.rec.bank), entry.rec.timestamp);
  endfunction

  task automatic stats_write(input logic [15:0] addr, input logic [31:0] data);
    /* verilator no_inline_task */
    logic [1:0] resp;
    int counted;
    u_axil.write(addr, data, resp);
    model_errors(zqs_write(u_axil.response_cycle, int'(addr), data, 15, int'(resp), counted) == 0 ?
                 0 : 1, $sformatf("statistics write 0x%04h: %s", addr, zqs_last_error()));
    if (counted != 0) env_refused++;
  endtask

  task automatic stats_read(input logic [15:0] addr, output logic [31:0] data,
                            output logic [1:0] resp);
    /* verilator no_inline_task */
    longint unsigned issued;
    int counted;
    issued = cycle;
    u_axil.read(addr, data, resp);
    model_errors(zqs_read(issued, cycle, int'(addr), data, int'(resp), counted) == 0 ? 0 : 1,
                 $sformatf("statistics read 0x%04h: %s", addr, zqs_last_error()));
    if (counted != 0) env_refused++;
  endtask

  task automatic env_stats_ctrl(input bit freeze, input bit clear_moments = 0,
                                input bit clear_hist = 0);
    /* verilator no_inline_task */
    stats_write(ZqRegStatsCtrl, {29'd0, clear_hist, clear_moments, freeze});
  endtask

  task automatic env_stats_set_hist(input int channel, input int state, input int offset_i,
                                    input int offset_q, input int shift_i, input int shift_q);
    /* verilator no_inline_task */
    stats_write(ZqRegHistSelect, 32'(channel) | (32'(state) << 8));
    stats_write(ZqRegHistOffset, {16'(offset_q), 16'(offset_i)});
    stats_write(ZqRegHistShift, 32'(shift_i) | (32'(shift_q) << 8));
  endtask

  task automatic env_stats_wait_clears();
    /* verilator no_inline_task */
    logic [31:0] data;
    logic [1:0] resp;
    int polls;
    polls = 0;
    do begin
      stats_read(ZqRegStatsStatus, data, resp);
      polls++;
      if (polls > 2000) begin
        env_fail("statistics clears still running");
        return;
      end
    end while (data[1:0] != 0);
  endtask

  // Moments of the 32 channels and the whole histogram against the model,
  // read while frozen; the freeze is undone when it was not set before.
  task automatic env_stats_compare(input bit with_hist = 1'b1);
    /* verilator no_inline_task */
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned counts[StatsBins];
    bit was_frozen;
    int saved;
    saved = u_axil.max_delay;
    u_axil.max_delay = 0;
    was_frozen = zqs_frozen() != 0;
    if (!was_frozen) env_stats_ctrl(1'b1);
    env_stats_wait_clears();
    for (int c = 0; c < 256; c++)
      for (int s = 0; s < ZqStates; s++) begin
        if (c < Channels) begin
          stats_write(ZqRegMomentSelect, 32'(c) | (32'(s) << 8));
          for (int k = 0; k < 12; k++) begin
            stats_read(ZqRegMomentBase + 16'(4 * k), data, resp);
            stats_words[(3*c+s)*12+k] = data;
          end
        end else begin
          for (int k = 0; k < 12; k++) stats_words[(3*c+s)*12+k] = zqs_moment_word(c, s, k);
        end
      end
    model_errors(zqs_check_moments(stats_words) == 0 ? 0 : 1,
                 $sformatf("moments: %s", zqs_last_error()));
    if (with_hist) begin
      for (int b = 0; b < StatsBins; b++) begin
        stats_read(ZqRegHistBase + 16'(4 * b), data, resp);
        counts[b] = data;
      end
      model_errors(zqs_check_hist(counts) == 0 ? 0 : 1, $sformatf("histogram: %s",
                                                                  zqs_last_error()));
    end
    $display("statistics: moments of %0d channels and %0d bins compared, %0d labelled records",
             Channels, with_hist ? StatsBins : 0, zqs_labelled());
    if (!was_frozen) env_stats_ctrl(1'b0);
    u_axil.max_delay = saved;
  endtask

  // Field of one moment entry as the last env_stats_compare read it.
  function automatic longint env_stats_field(input int channel, input int state, input int field);
    int base;
    logic [47:0] value;
    base = (3 * channel + state) * 12 + 2 * field;
    value = {stats_words[base+1][15:0], stats_words[base]};
    return field == 1 || field == 2 || field == 5 ? longint'($signed(value)) : longint'(value);
  endfunction

  task automatic env_capture_arm(input bit filter, input int channel);
    /* verilator no_inline_task */
    stats_write(ZqRegCaptureCtrl, 32'h1 | (32'(filter) << 1) | (32'(channel) << 8));
  endtask

  task automatic env_capture_wait_full(input int max_cycles = 200_000);
    /* verilator no_inline_task */
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned start;
    start = cycle;
    do begin
      stats_read(ZqRegCaptureStatus, data, resp);
      if (data[16] && cycle - start > longint'(max_cycles)) begin
        env_fail("capture still running");
        return;
      end
    end while (data[16]);
  endtask

  // The stored records against the model's, as a set: the merge may order
  // records of different lanes otherwise than the feedback cycles do.
  task automatic env_capture_read_all();
    /* verilator no_inline_task */
    logic [31:0] data;
    logic [1:0] resp;
    logic [127:0] seen;
    int stored;
    int used[int];
    bit found;
    int saved;
    saved = u_axil.max_delay;
    u_axil.max_delay = 0;
    stats_read(ZqRegCaptureStatus, data, resp);
    stored = int'(data[10:0]);
    if (stored != zqs_capture_count())
      env_fail($sformatf("capture holds %0d records, model %0d", stored, zqs_capture_count()));
    for (int n = 0; n < stored; n++) begin
      for (int w = 0; w < 4; w++) begin
        stats_read(ZqRegCaptureBase + 16'(16 * n + 4 * w), data, resp);
        seen[32*w+:32] = data;
      end
      found = 0;
      for (int k = (n > 160 ? n - 160 : 0); k < n + 160 && k < zqs_capture_count(); k++) begin
        if (used.exists(k)) continue;
        if (seen == {zqs_capture_word(k, 3), zqs_capture_word(k, 2), zqs_capture_word(k, 1),
                     zqs_capture_word(k, 0)}) begin
          used[k] = 1;
          found = 1;
          break;
        end
      end
      if (!found) env_fail($sformatf("capture record %0d 0x%032h is not a record of the stream", n,
                                     seen));
    end
    u_axil.max_delay = saved;
  endtask
