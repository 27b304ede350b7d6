  // DEPTH RULE
  // The model checks every round that leaves the block against the DEPTH rule
  // (see zqm_out_cycle); this prints what it checked.
  function automatic void report_depth_rule(output longint emitted, output longint dropped);
    longint permitted, emitted_slack, dropped_slack;
    zqm_depth_summary(emitted, dropped, permitted, emitted_slack, dropped_slack);
    $display("%s", $sformatf({"depth rule: %0d emitted and %0d dropped rounds checked (%0d ",
                              "dropped under the queue-full rule), smallest margins %0d and %0d ",
                              "cycles"}, emitted, dropped, permitted, emitted_slack,
                             dropped_slack));
  endfunction

  // BURSTY DECODER
  // Rounds with final rounds now and then, against a decoder that takes frames
  // in random bursts and stalls, so that rounds are dropped and kept at every
  // fill of the output FIFO. Some phases stall the decoder, send a burst of
  // rounds and then nothing, so exactly DEPTH rounds are left waiting when the
  // decoder comes back. The model fails a run on a drop the rule did not
  // require and on a required drop that did not happen.
  //
  // The specification leaves open whether the emitter takes a round once the
  // output has room for its first beat or for its whole frame, so the model
  // allows either, and a required drop is seen only as far as the frame is
  // short. The first run has 6 to 24 checks and data qubits at one point per
  // clock; the second has frames of one beat (one or two checks, no data
  // qubit) and gaps in the source, so rounds are spaced well beyond the
  // emitter's allowances and a drop one round early or late is seen.
  task automatic bursty_depth_run(input int depth, input bit one_beat);
    logic [15:0] start;
    logic [15:0] round;
    int rounds;
    int phases;
    int stall;
    longint emitted, dropped, permitted, emitted_slack, dropped_slack;
    reset_block();
    start = 16'($urandom);
    if (one_beat) begin
      bring_up($urandom_range(2, 1), 0, 3000, depth, start, 64'($urandom), 0, 0.0);
      u_source.gap_percent = 80;
      u_source.max_gap = 24;
      phases = 24;
    end else begin
      bring_up($urandom_range(24, 6), $urandom_range(3, 0), 3000, depth, start, 64'($urandom),
               0, 0.0);
      u_source.gap_percent = 0;
      phases = 16;
    end
    // a stall long enough to fill the output FIFO
    stall = one_beat ? 3200 : 600;
    round = start;
    for (int phase = 0; phase < phases; phase++) begin
      rounds = $urandom_range(80, 20);
      case ($urandom_range(3, 0))
        0: begin
          // stall, a burst of rounds, then nothing until the decoder returns
          u_sink.set_mode(SinkNever);
          send_rounds(round, rounds, 7);
          u_source.wait_idle();
          wait_cycles($urandom_range(stall, 100));
          u_sink.max_on = $urandom_range(40, 1);
          u_sink.max_off = $urandom_range(40, 1);
          u_sink.set_mode(SinkBursts);
        end
        1: begin
          u_sink.ready_percent = $urandom_range(one_beat ? 8 : 60, one_beat ? 1 : 10);
          u_sink.set_mode(SinkRandom);
          send_rounds(round, rounds, 5);
        end
        default: begin
          u_sink.max_on = $urandom_range(120, 4);
          u_sink.max_off = $urandom_range(one_beat ? stall : 600, 20);
          u_sink.set_mode(SinkBursts);
          send_rounds(round, rounds, 9);
        end
      endcase
      round += 16'(rounds);
      // now and then the source pauses while the decoder catches up
      if ($urandom_range(3, 0) == 0) begin
        u_source.wait_idle();
        wait_cycles($urandom_range(300, 1));
      end
    end
    finish_run();
    zqm_depth_summary(emitted, dropped, permitted, emitted_slack, dropped_slack);
    $display("depth %0d: %0d checks, %0d frames, %0d gap frames naming %0d rounds", depth,
             check_count, frame_tally, gap_frame_tally, gap_round_tally);
    expect_activity(longint'(round - start) * check_count, 100);
    if (dropped < 20 || emitted < 100)
      fail($sformatf("DEPTH %0d: only %0d dropped and %0d emitted rounds checked", depth,
                     dropped, emitted));
  endtask

  task automatic test_bursty_depth();
    int depths[$];
    int depth;
    depth = int'(plusarg_or("depth", 0));
    if (depth != 0) depths.push_back(depth);
    else depths = '{1, 4, 16};
    foreach (depths[d]) begin
      bursty_depth_run(depths[d], 1'b0);
      bursty_depth_run(depths[d], 1'b1);
    end
  endtask
