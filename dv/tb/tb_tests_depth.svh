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
  // Rounds at one point per clock, with final rounds now and then, against a
  // decoder that takes frames in random bursts and stalls, so that rounds are
  // dropped and kept at every fill of the output FIFO. Some phases stall the
  // decoder, send a burst of rounds and then nothing, so exactly DEPTH rounds
  // are left waiting when the decoder comes back. The model fails a run on a
  // drop the rule did not require and on a required drop that did not happen.
  task automatic bursty_depth_run(input int depth);
    logic [15:0] start;
    logic [15:0] round;
    int rounds;
    int phases;
    longint emitted, dropped, permitted, emitted_slack, dropped_slack;
    reset_block();
    start = 16'($urandom);
    bring_up($urandom_range(24, 6), $urandom_range(3, 0), 3000, depth, start, 64'($urandom), 0,
             0.0);
    u_source.gap_percent = 0;
    round = start;
    phases = 16;
    for (int phase = 0; phase < phases; phase++) begin
      rounds = $urandom_range(80, 20);
      case ($urandom_range(3, 0))
        0: begin
          // stall, a burst of rounds, then nothing until the decoder returns
          u_sink.set_mode(SinkNever);
          send_rounds(round, rounds, 7);
          u_source.wait_idle();
          wait_cycles($urandom_range(400, 100));
          u_sink.max_on = $urandom_range(40, 1);
          u_sink.max_off = $urandom_range(40, 1);
          u_sink.set_mode(SinkBursts);
        end
        1: begin
          u_sink.ready_percent = $urandom_range(60, 10);
          u_sink.set_mode(SinkRandom);
          send_rounds(round, rounds, 5);
        end
        default: begin
          u_sink.max_on = $urandom_range(120, 4);
          u_sink.max_off = $urandom_range(600, 20);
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
    int depth;
    depth = int'(plusarg_or("depth", 0));
    if (depth != 0) begin
      bursty_depth_run(depth);
    end else begin
      bursty_depth_run(1);
      bursty_depth_run(4);
      bursty_depth_run(16);
    end
  endtask
