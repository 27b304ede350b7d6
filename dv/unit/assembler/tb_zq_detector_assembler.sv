// Unit testbench of the detector assembler with its own frame builder.
module tb_zq_detector_assembler;

  import zq_pkg::*;
  import tb_zq_assembler_pkg::*;

  localparam zq_cfg_t Cfg = ZqCfgIq;
  localparam int unsigned Lat = ZqLaneLatency;
  localparam int unsigned WaitLimit = 200000;

  `include "tb_zq_assembler_dut.svh"

  // STANDALONE BOXPLUS SWEEP
  zq_llr_t sweep_a = '0;
  zq_llr_t sweep_b = '0;
  logic sweep_a_erased = 1'b0;
  logic sweep_b_erased = 1'b0;
  zq_llr_t sweep_value;
  logic sweep_erased;

  zq_boxplus u_sweep (
      .clk_i     (clk_i),
      .a_i       (sweep_a),
      .a_erased_i(sweep_a_erased),
      .b_i       (sweep_b),
      .b_erased_i(sweep_b_erased),
      .value_o   (sweep_value),
      .erased_o  (sweep_erased)
  );

  task automatic boxplus_sweep();
    int exp_value [$];
    int exp_erased[$];
    int pairs = 0;
    for (int a = -128; a <= 127; a++) begin
      for (int b = -128; b <= 127; b++) begin
        @(negedge clk_i);
        sweep_a = zq_llr_t'(a);
        sweep_b = zq_llr_t'(b);
        sweep_a_erased = ($urandom_range(15) == 0);
        sweep_b_erased = ($urandom_range(15) == 0);
        exp_erased.push_back(sweep_a_erased | sweep_b_erased);
        exp_value.push_back((sweep_a_erased | sweep_b_erased) ? 0 : zqm_boxplus(a, b));
        if (zqm_boxplus(a, b) != boxplus_sv(a, b)) begin
          fail($sformatf(
               "boxplus(%0d, %0d): model %0d, testbench %0d",
               a,
               b,
               zqm_boxplus(
                   a, b
               ),
               boxplus_sv(
                   a, b
               )
               ));
        end
        if (exp_value.size() > 3) begin
          int v, e;
          v = exp_value.pop_front();
          e = exp_erased.pop_front();
          if (int'(sweep_value) != v || int'(sweep_erased) != e) begin
            fail($sformatf("boxplus: got %0d/%0d, expected %0d/%0d", sweep_value, sweep_erased, v, e
                 ));
          end
          pairs++;
        end
      end
    end
    checks += pairs;
    $display("tb: boxplus sweep, %0d pairs", pairs);
  endtask

  // OUTPUT READY
  int burst_left = 0;
  int burst_low_max = 400;
  bit burst_high = 1'b1;

  always @(negedge clk_i) begin
    case (tready_mode)
      0: m_axis_det_rsp_i.tready <= 1'b1;
      1: m_axis_det_rsp_i.tready <= $urandom_range(99) < tready_pct;
      3: m_axis_det_rsp_i.tready <= 1'b0;
      default: begin
        if (burst_left == 0) begin
          burst_high = !burst_high;
          burst_left = burst_high ? 20 + $urandom_range(300) : 20 + $urandom_range(burst_low_max);
        end
        burst_left--;
        m_axis_det_rsp_i.tready <= burst_high;
      end
    endcase
  end

  // COVERAGE
  // Only counts how often the waiting FIFO was one short of full; no expected value uses it.
  int crowded_cycles = 0;

  always @(posedge clk_i) begin
    if (rst_ni && dut.u_round_queue.crowded) crowded_cycles++;
  end

  // MONITOR
  bit mid_frame = 1'b0;
  bit after_reset = 1'b0;
  bit stalled_q = 1'b0;
  zq_axis_req_t stalled_req;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      // Before the first edge in the power-on reset the flops are still unknown.
      if ((!initial_reset || reset_edges > 0) && m_axis_det_req_o.tvalid !== 1'b0) begin
        fail("m_axis_det valid during reset");
      end
      reset_edges++;
      stalled_q = 1'b0;
    end else begin
      initial_reset = 1'b0;
      reset_edges   = 0;
      if (after_reset) begin
        if (m_axis_det_req_o.tvalid !== 1'b0) fail("beat offered in the first cycle after reset");
        after_reset = 1'b0;
      end
      if (stalled_q && (m_axis_det_req_o !== stalled_req)) fail("m_axis_det changed while stalled");
      stalled_q   = m_axis_det_req_o.tvalid && !m_axis_det_rsp_i.tready;
      stalled_req = m_axis_det_req_o;
      if (m_axis_det_req_o.tvalid && m_axis_det_rsp_i.tready) begin
        beats.push_back(m_axis_det_req_o.tdata);
        mid_frame = !m_axis_det_req_o.tlast;
        if (m_axis_det_req_o.tlast) begin
          check_frame();
          beats.delete();
        end
      end
      count_outputs();
    end
  end

  // SEQUENCING
  task automatic wait_idle(int cycles);
    int quiet = 0;
    int n = 0;
    while (quiet < cycles) begin
      @(posedge clk_i);
      quiet = busy_o ? 0 : quiet + 1;
      if (++n > WaitLimit) begin
        fail("assembler never drained");
        return;
      end
    end
  endtask

  task automatic do_reset();
    @(negedge clk_i);
    rst_ni = 1'b0;
    res_valid_i = 1'b0;
    close_valid_i = 1'b0;
    tready_mode = 0;
    repeat (3) @(negedge clk_i);
    beats.delete();
    mid_frame = 1'b0;
    gen++;
    chk_gen  = gen;
    exp_next = 0;
    erase_prev();
    boundary_end.delete();
    boundary_gen.delete();
    boundary_start.delete();
    skip_gen.delete();
    skip_first.delete();
    skip_size.delete();
    {seen_frames, seen_gaps, seen_dropped, seen_skipped, want_discards} = '0;
    {dut_frames, dut_gaps, dut_dropped, dut_discards} = '0;
    rst_ni = 1'b1;
    after_reset = 1'b1;
  endtask

  // Configures and restarts the assembler for the next generation, which starts at start.
  task automatic restart(phase_t ph, int end_round);
    @(negedge clk_i);
    check_count_i = ZqCountW'(ph.check_count);
    data_count_i = ZqCountW'(ph.data_count);
    depth_i = ZqDepthW'(ph.depth);
    round_start_i = zq_round_t'(ph.start);
    repeat (3) @(negedge clk_i);
    gen++;
    boundary_end.push_back(end_round & 16'hFFFF);
    boundary_gen.push_back(gen);
    boundary_start.push_back(ph.start & 16'hFFFF);
    if (m_axis_det_req_o.tvalid) restarts_with_frames++;
    restart_i = 1'b1;
    @(negedge clk_i);
    restart_i = 1'b0;
    if (emit_round_o != zq_round_t'(ph.start)) fail("next round to emit not set by restart");
  endtask

  zq_round_t emit_at_ready;  // next round to emit when the decoder becomes ready

  // Plays one phase; returns the round after its last group.
  task automatic run_phase(string name, phase_t ph, bit first_after_reset, ref int end_round);
    int last_round;
    int dropped_before;
    bit did_reset;
    if (first_after_reset) begin
      @(negedge clk_i);
      check_count_i = ZqCountW'(ph.check_count);
      data_count_i = ZqCountW'(ph.data_count);
      depth_i = ZqDepthW'(ph.depth);
      ph.start = 0;
      repeat (3) @(negedge clk_i);
      gen_check[gen] = ph.check_count;
    end else begin
      restart(ph, end_round);
    end
    dropped_before = dut_dropped;
    if (ph.exact_fit != 0) begin
      last_round = generate_fit(ph);
      ph.rounds  = last_round - ph.start;
    end else if (ph.resync_jump != 0) begin
      last_round = generate_resync(ph);
    end else if (ph.far_jump != 0) begin
      last_round = generate_far_resync(ph);
    end else if (ph.long_skips != 0) begin
      last_round = generate_long_gap(ph);
    end else if (ph.span_case != 0) begin
      last_round = generate_span(ph);
    end else if (ph.resync_chain) begin
      last_round = generate_resync_chain(ph);
    end else if (ph.wrap_case != 0) begin
      last_round = generate_resync_wrap(ph);
    end else begin
      last_round = generate_phase(ph);
    end
    tready_mode = ph.tready_mode;
    tready_pct  = ph.tready_pct;
    did_reset   = 1'b0;
    for (int t = 0; t < close_ev.size() + Lat; t++) begin
      if (ph.reset_after > 0 && t >= ph.reset_after && mid_frame) begin
        do_reset();
        did_reset = 1'b1;
        break;
      end
      @(negedge clk_i);
      if (span_probe_at != 0 && t == span_probe_at) span_probe_round = emit_round_o;
      if (ready_at != 0 && t == ready_at) begin
        tready_mode   = 0;
        emit_at_ready = emit_round_o;
      end
      close_valid_i = t < close_ev.size() && close_ev[t].valid;
      close_i = t < close_ev.size() ? close_ev[t].token : zq_close_t'({$urandom, $urandom});
      close_mask_i = t < close_ev.size() ? close_ev[t].mask : '1;
      res_valid_i = t >= Lat && t - Lat < rec_ev.size() && rec_ev[t-Lat].valid;
      res_i = (t >= Lat && t - Lat < rec_ev.size()) ? rec_ev[t-Lat].res : '0;
    end
    @(negedge clk_i);
    close_valid_i = 1'b0;
    res_valid_i   = 1'b0;
    if (ph.reset_after > 0) begin
      if (!did_reset) fail($sformatf("%s: no frame was cut by the reset", name));
      end_round = 0;
      $display("tb: %s, reset mid-frame", name);
      return;
    end
    if (ph.tready_mode == 2) tready_mode = 1;
    if (ph.tready_pct < 30) tready_pct = 50;
    wait_idle(4);
    end_round = last_round;
    if (ph.drain) begin
      wait_output_empty();
      if (exp_next != (last_round & 16'hFFFF)) begin
        fail($sformatf("%s: output stopped before round %0d, at %0d", name, last_round, exp_next));
      end
      compare_counters(name);
    end else begin
      tready_mode = 3;
    end
    if (ph.no_drops && dut_dropped != dropped_before) begin
      fail($sformatf(
           "%s: %0d rounds dropped with the output ready", name, dut_dropped - dropped_before));
    end
    phase_dropped = dut_dropped - dropped_before;
    if (ph.exact_fit != 0 && phase_dropped != 0) begin
      fail($sformatf(
           "%s: %0d rounds dropped, the frame that fits was not taken", name, phase_dropped));
    end
    $display("tb: %s, %0d rounds to %0d, %0d dropped, %0d frames, %0d gaps so far", name,
             ph.rounds, last_round & 16'hFFFF, phase_dropped, seen_frames, seen_gaps);
  endtask

  // One-beat frames fill the output FIFO behind a stalled decoder and stay there across the
  // restart that starts the next phase.
  task automatic fill_output(string name, bit first_after_reset, ref int end_round);
    phase_t ph;
    ph = phase_default();
    ph.check_count = 2;
    ph.miss_pct = 0;
    ph.rounds = OutBeats;
    ph.start = 3000;
    ph.tready_mode = 3;
    ph.drain = 1'b0;
    run_phase(name, ph, first_after_reset, end_round);
  endtask

  // Spans of 2^16 rounds and more from the next round to emit, after a phase that fills the
  // slots they use with other values.
  task automatic run_spans();
    phase_t ph;
    automatic int end_round = 0;
    automatic string names[4] = '{
        "span of 2^16 rounds, record in the handover cycle",
        "span of 2^16 rounds, record one cycle after the handover",
        "span of 2^16 + 66 rounds, records of an older round after the last handover",
        "span of 2^16 rounds behind a waiting head and a full output"
    };
    int gaps_before;

    ph = phase_default();
    ph.check_count = 6;
    ph.data_count = 4;
    ph.final_pct = 100;
    ph.miss_pct = 0;
    ph.rounds = 4;
    run_phase("span, slots filled", ph, 1'b1, end_round);

    for (int i = 1; i <= 4; i++) begin
      if (i == 4) fill_output("span, output filled", 1'b0, end_round);
      ph = phase_default();
      ph.check_count = 6;
      ph.data_count = 4;
      ph.miss_pct = 0;
      ph.span_case = i;
      ph.start = i == 3 ? 1000 : i == 4 ? 5000 : 0;
      ph.tready_mode = i == 4 ? 3 : 0;
      gaps_before = seen_gaps;
      run_phase(names[i-1], ph, 1'b0, end_round);
      span_probe_at = 0;
      if (span_probe_round != ph.start) begin
        fail($sformatf("%s: next round to emit %0d at the last record, not %0d", names[i-1],
                       span_probe_round, ph.start));
      end
      if (seen_gaps - gaps_before != (i == 3 ? 2 : 1)) begin
        fail($sformatf("%s: %0d gap frames", names[i-1], seen_gaps - gaps_before));
      end
    end

    wait_output_empty();
    compare_counters("end");
    if (want_discards != 0) fail("span: records expected to be discarded");
  endtask

  // Records of rounds abandoned by earlier skips reach slot 0 after three skips that span more
  // than 2^15 rounds, before the round that takes the slot.
  task automatic run_resync_chain();
    phase_t ph;
    automatic int end_round = 0;
    ph = phase_default();
    ph.check_count = ChainChecks;
    ph.miss_pct = 0;
    ph.rounds = 1;
    ph.resync_chain = 1'b1;
    run_phase("three resyncs over half the round range", ph, 1'b1, end_round);
    if (seen_frames != 1 || seen_skipped != 36597 || seen_dropped != 0) begin
      fail($sformatf("resync chain: %0d frames, %0d rounds skipped, %0d dropped", seen_frames,
                     seen_skipped, seen_dropped));
    end
    if (want_discards != 0) fail("resync chain: records expected to be discarded");
  endtask

  // Skips of 2^16 rounds in all, after which a new round takes the number and slot of a round
  // abandoned a few cycles before. Every case runs with the output ready, then again behind an
  // output FIFO filled by the previous phase and a stalled decoder, which becomes ready once
  // every record has reached the assembler. +wrap_case=N runs case N alone.
  // Four ranges of 2^15 rounds merge behind the stalled output into one gap frame, whose count
  // saturates and cannot tell 2^17 rounds from 2^16, so case 5 runs with the output ready only.
  task automatic run_resync_wrap();
    phase_t ph;
    automatic int end_round = 0;
    automatic bit first = 1'b1;
    automatic string names[6] = '{
        "three resyncs skipping 2^16 rounds",
        "two skips of 2^15 rounds, tightest timing",
        "three resyncs skipping 2^16 rounds, two abandoned records",
        "three resyncs skipping 2^16 rounds, abandoned record hidden by the mask",
        "four skips of 2^15 rounds, tightest timing",
        "three resyncs skipping 2^16 rounds, two abandoned rounds"
    };
    int only, fillers, frames_before, skipped_before, dropped_before;
    if (!$value$plusargs("wrap_case=%d", only)) only = 0;

    for (int stalled = 0; stalled < 2; stalled++) begin
      for (int i = 1; i <= 6; i++) begin
        string name;
        if ((only != 0 && i != only) || (stalled && i == 5)) continue;
        name = stalled ? {names[i-1], ", output stalled"} : names[i-1];
        frames_before = seen_frames;
        skipped_before = seen_skipped;
        dropped_before = seen_dropped;
        fillers = 0;

        if (stalled) begin
          fill_output("wrap, output filled", first, end_round);
          first = 1'b0;
          fillers = OutBeats;
        end

        ph = phase_default();
        ph.check_count = i inside {3, 4} ? 3 : 2;
        ph.miss_pct = 0;
        ph.rounds = i == 6 ? 6 : 5;
        ph.wrap_case = i;
        ph.start = stalled ? 40000 : 0;
        ph.tready_mode = stalled ? 3 : 0;
        run_phase(name, ph, first, end_round);
        first = 1'b0;
        if (seen_frames - frames_before != fillers + ph.rounds ||
            seen_skipped - skipped_before != (i == 5 ? 131072 : 65536) ||
            seen_dropped != dropped_before) begin
          fail($sformatf("%s: %0d frames, %0d rounds skipped, %0d dropped", name,
                         seen_frames - frames_before, seen_skipped - skipped_before,
                         seen_dropped - dropped_before));
        end
      end
    end
    if (want_discards != 0) fail("resync wrap: records expected to be discarded");
  endtask

  initial begin
    phase_t ph;
    automatic int end_round = 0;
    string test;
    init_reference();
    erase_prev();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    after_reset = 1'b1;

    if (!$value$plusargs("test=%s", test)) test = "all";
    if (test inside {"span", "resync_chain", "resync_wrap"}) begin
      if (test == "span") run_spans();
      else if (test == "resync_chain") run_resync_chain();
      else run_resync_wrap();
      $display("tb_zq_detector_assembler: %0d passed, %0d failed",
               checks > errors ? checks - errors : 0, errors);
      if (errors != 0) $fatal(1, "tb_zq_detector_assembler: %0d errors", errors);
      $finish;
    end else if (test != "all") begin
      $fatal(1, "tb_zq_detector_assembler: no test %s", test);
    end

    boxplus_sweep();

    // Throughput: one point a clock, output always ready, depth 1.
    ph = phase_default();
    ph.check_count = 1;
    ph.depth = 1;
    ph.rounds = 600;
    run_phase("n1", ph, 1'b1, end_round);

    ph.check_count = 2;
    ph.rounds = 400;
    ph.start = 300;
    run_phase("n2", ph, 1'b0, end_round);

    ph.check_count = 3;
    ph.rounds = 300;
    ph.start = 65400;
    run_phase("n3 across the round wrap", ph, 1'b0, end_round);

    ph = phase_default();
    ph.check_count = 4;
    ph.data_count = 1;
    ph.final_pct = 25;
    ph.depth = 1;
    ph.rounds = 300;
    ph.start = 1000;
    run_phase("n4 and final n5", ph, 1'b0, end_round);

    ph.check_count = 5;
    ph.data_count = 3;
    ph.start = 1400;
    ph.drain = 1'b0;
    run_phase("n5 and final n8", ph, 1'b0, end_round);

    ph = phase_default();
    ph.check_count = 255;
    ph.rounds = 25;
    ph.depth = 1;
    ph.start = 2000;
    run_phase("n255", ph, 1'b0, end_round);

    ph.check_count = 256;
    ph.start = 2100;
    run_phase("n256", ph, 1'b0, end_round);

    ph.check_count = 240;
    ph.data_count = 16;
    ph.final_pct = 40;
    ph.rounds = 30;
    ph.start = 2200;
    run_phase("n240 and final n256", ph, 1'b0, end_round);

    ph.check_count = 200;
    ph.data_count = 55;
    ph.final_pct = 50;
    ph.rounds = 20;
    ph.start = 2300;
    run_phase("n200 and final n255", ph, 1'b0, end_round);

    // Frames held in the output FIFO across the next restart.
    ph = phase_default();
    ph.check_count = 8;
    ph.rounds = 10;
    ph.start = 4000;
    ph.tready_mode = 3;
    ph.drain = 1'b0;
    run_phase("output held", ph, 1'b0, end_round);

    // Out-of-order arrival within and across rounds.
    ph = phase_default();
    ph.check_count = 20;
    ph.data_count = 8;
    ph.final_pct = 30;
    ph.window = 8;
    ph.idle_pct = 10;
    ph.junk_pct = 30;
    ph.discard_pct = 5;
    ph.rounds = 300;
    ph.start = 5000;
    run_phase("interleaved", ph, 1'b0, end_round);

    // A round lagging 15 rounds behind with the output ready.
    ph = phase_default();
    ph.check_count = 6;
    ph.data_count = 2;
    ph.final_pct = 20;
    ph.window = 16;
    ph.lag_every = 20;
    ph.rounds = 200;
    ph.start = 6000;
    run_phase("lagging round", ph, 1'b0, end_round);

    ph.check_count = 256;
    ph.data_count = 0;
    ph.final_pct = 0;
    ph.lag_every = 16;
    ph.rounds = 40;
    ph.start = 7000;
    run_phase("lagging round n256", ph, 1'b0, end_round);

    // Exactly depth rounds wait behind the round being emitted: none may be dropped.
    for (int i = 0; i < 2; i++) begin
      automatic int depths[2] = '{1, 4};
      ph = phase_default();
      ph.check_count = 40;
      ph.depth = depths[i];
      ph.window = depths[i] + 1;
      ph.lag_every = 2 * depths[i] + 3;
      ph.rounds = 120;
      ph.start = 8000 + 500 * i;
      run_phase($sformatf("lagging round depth %0d", depths[i]), ph, 1'b0, end_round);
    end

    // Skipped ranges with the output ready.
    ph = phase_default();
    ph.check_count = 10;
    ph.data_count = 4;
    ph.final_pct = 20;
    ph.window = 4;
    ph.skip_pct = 8;
    ph.skip_max = 200;
    ph.junk_pct = 20;
    ph.rounds = 300;
    ph.start = 9000;
    run_phase("skips", ph, 1'b0, end_round);

    // Random output stalls at depth 1, 4 and 16.
    for (int i = 0; i < 3; i++) begin
      automatic int depths[3] = '{1, 4, 16};
      ph = phase_default();
      ph.check_count = 1 + $urandom_range(i == 0 ? 40 : 8);
      ph.data_count = $urandom_range(i == 0 ? 10 : 3);
      ph.final_pct = 20;
      ph.depth = depths[i];
      ph.window = 1 + $urandom_range(6);
      ph.idle_pct = 20;
      ph.skip_pct = 4;
      ph.junk_pct = 20;
      ph.discard_pct = 5;
      ph.rounds = 800;
      ph.start = 20000 + 1000 * i;
      ph.tready_mode = 2;
      ph.no_drops = 1'b0;
      ph.drain = (i != 1);
      burst_low_max = 1500;
      run_phase($sformatf("stalls depth %0d", depths[i]), ph, 1'b0, end_round);
      if (phase_dropped == 0) fail("stall phase dropped no round");
    end

    // Long skipped ranges while rounds wait behind a stalled output.
    ph = phase_default();
    ph.check_count = 30;
    ph.data_count = 6;
    ph.final_pct = 20;
    ph.window = 4;
    ph.skip_pct = 15;
    ph.skip_max = 200;
    ph.rounds = 400;
    ph.start = 25000;
    ph.tready_mode = 2;
    ph.no_drops = 1'b0;
    run_phase("long skips with stalls", ph, 1'b0, end_round);
    burst_low_max = 400;

    // A resync jumping 1000 rounds while older rounds wait, with the decoder stalled. With
    // depth 16 every old round is emitted; with depth 2 most are dropped into a gap frame.
    for (int i = 0; i < 2; i++) begin
      automatic int depths[2] = '{16, 2};
      ph = phase_default();
      ph.check_count = 120;
      ph.data_count = 8;
      ph.final_pct = 25;
      ph.miss_pct = 5;
      ph.depth = depths[i];
      ph.start = 26000 + 2000 * i;
      ph.resync_old = 18;
      ph.resync_jump = 1000;
      ph.resync_fresh = 16;
      ph.rounds = ph.resync_old + ph.resync_fresh;
      ph.tready_mode = 3;
      ph.no_drops = depths[i] == 16;
      run_phase($sformatf("resync behind a stalled decoder, depth %0d", depths[i]), ph, 1'b0,
                end_round);
      if (depths[i] == 2 && phase_dropped == 0) fail("resync with depth 2 dropped no round");
    end

    // Runs of skipped ranges behind a stalled round fill the waiting FIFO.
    ph = phase_default();
    ph.check_count = 2;
    ph.skip_pct = 85;
    ph.skip_max = 3;
    ph.rounds = 1500;
    ph.start = 28000;
    ph.tready_mode = 2;
    ph.no_drops = 1'b0;
    burst_low_max = 3000;
    crowded_cycles = 0;
    run_phase("skip storm", ph, 1'b0, end_round);
    burst_low_max = 400;
    if (crowded_cycles == 0) fail("skip storm never filled the waiting FIFO");

    ph = phase_default();
    ph.check_count = 3;
    ph.depth = 4;
    ph.window = 3;
    ph.rounds = 2000;
    ph.start = 30000;
    ph.tready_mode = 1;
    ph.tready_pct = 40;
    ph.no_drops = 1'b0;
    run_phase("random ready, small frames", ph, 1'b0, end_round);

    // Reset in the middle of a frame, then traffic from round 0.
    ph = phase_default();
    ph.check_count = 50;
    ph.data_count = 10;
    ph.final_pct = 30;
    ph.rounds = 60;
    ph.start = 40000;
    ph.tready_mode = 1;
    ph.tready_pct = 50;
    ph.no_drops = 1'b0;
    ph.reset_after = 2000;
    run_phase("reset", ph, 1'b0, end_round);

    ph = phase_default();
    ph.check_count = 12;
    ph.data_count = 4;
    ph.final_pct = 25;
    ph.window = 4;
    ph.rounds = 200;
    run_phase("after reset", ph, 1'b1, end_round);

    ph.start = 100;
    ph.discard_pct = 10;
    run_phase("discards", ph, 1'b0, end_round);

    // A frame that needs exactly the free beats of the output FIFO, a detector or a final
    // frame, with or without a gap frame ahead of it.
    for (int i = 0; i < 4; i++) begin
      string name;
      ph = phase_default();
      ph.check_count = 26;
      ph.data_count = 8;
      ph.depth = 1;
      ph.start = 50000 + 100 * i;
      ph.exact_fit = 1 + i % 2;
      ph.fit_gap = i >= 2;
      ph.tready_mode = 3;
      ph.no_drops = 1'b0;
      name = {"exact fit, ", ph.exact_fit == 2 ? "final" : "detector", " frame"};
      run_phase(ph.fit_gap ? {name, " after a gap"} : name, ph, 1'b0, end_round);
    end

    // A resync of 2^15 - 1 rounds behind three stalled rounds, the final round after it
    // handed over before the decoder resumes. A phase of final rounds fills its slot first.
    ph = phase_default();
    ph.check_count = 250;
    ph.data_count = 6;
    ph.final_pct = 100;
    ph.miss_pct = 0;
    ph.rounds = 4;
    run_phase("far resync, slots filled", ph, 1'b0, end_round);

    begin
      int frames_before, gaps_before, far_round;
      ph.resync_old = 3;
      ph.far_jump = 32767;
      ph.rounds = ph.resync_old + 1;
      ph.tready_mode = 3;
      far_round = ph.resync_old + ph.far_jump;
      frames_before = seen_frames;
      gaps_before = seen_gaps;
      run_phase("far resync behind a stalled decoder", ph, 1'b0, end_round);
      if (seen_frames - frames_before != ph.rounds || seen_gaps - gaps_before != 1) begin
        fail($sformatf("far resync: %0d frames and %0d gap frames, expected %0d and 1",
                       seen_frames - frames_before, seen_gaps - gaps_before, ph.rounds));
      end

      // The case needs the final round to look behind the next round to emit.
      if ($signed(16'(far_round - int'(emit_at_ready))) >= 0) begin
        fail($sformatf("far resync: next round %0d when the decoder resumed, round %0d not behind",
                       emit_at_ready, far_round));
      end
    end

    // Skipped ranges of 20000 rounds merge behind a full output into one gap frame, 40000 rounds
    // with a dropped round, then 80000 rounds with the count saturated.
    for (int i = 0; i < 2; i++) begin
      int frames_before, gaps_before, dropped, rounds, first;
      string name;
      ph = phase_default();
      ph.check_count = 6;
      ph.miss_pct = 0;
      ph.leak_pct = 0;
      ph.depth = i == 0 ? 1 : 16;
      ph.long_skips = i == 0 ? 2 : 4;
      ph.long_jump = 20000;
      ph.rounds = OutBeats / frame_beats(ph.check_count) + 2;
      ph.start = 60000 + 1000 * i;
      ph.tready_mode = 3;
      ph.no_drops = 1'b0;
      name = $sformatf("%0d skipped ranges behind a full output, depth %0d", ph.long_skips,
                       ph.depth);
      dropped = ph.depth == 1 ? 1 : 0;
      rounds = ph.long_skips * ph.long_jump + dropped;
      first = (ph.start + ph.rounds - 2) & 16'hFFFF;
      frames_before = seen_frames;
      gaps_before = seen_gaps;
      run_phase(name, ph, 1'b0, end_round);
      if (seen_frames - frames_before != ph.rounds - dropped || seen_gaps - gaps_before != 1) begin
        fail($sformatf("%s: %0d frames and %0d gap frames", name, seen_frames - frames_before,
                       seen_gaps - gaps_before));
      end
      if (phase_dropped != dropped) fail($sformatf("%s: %0d rounds dropped", name, phase_dropped));
      if (gap_first != first || gap_last != ((first + rounds - 1) & 16'hFFFF) ||
          gap_count != saturated(rounds)) begin
        fail($sformatf("%s: gap frame %0d to %0d count %0d, expected %0d to %0d count %0d", name,
                       gap_first, gap_last, gap_count, first, (first + rounds - 1) & 16'hFFFF,
                       saturated(rounds)));
      end
    end

    wait_output_empty();
    compare_counters("end");
    if (restarts_with_frames == 0) fail("no restart found frames in the output FIFO");
    $display("tb: %0d restarts with frames queued", restarts_with_frames);
    $display("tb_zq_detector_assembler: %0d passed, %0d failed",
             checks > errors ? checks - errors : 0, errors);
    if (errors != 0) $fatal(1, "tb_zq_detector_assembler: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * 20_000_000);
    $fatal(1, "tb_zq_detector_assembler: timeout");
  end

endmodule
