// Reference model imports and shared types of the top-level testbench.
package tb_pkg;

  // REGISTERS THE PACKAGE DOES NOT NAME
  localparam logic [15:0] RegVersion = 16'h0030;
  localparam logic [31:0] VersionValue = 32'h0000_0100;

  // UNIT FUNCTIONS
  import "DPI-C" function int zqm_classify(input int unsigned words[12], input int i, input int q,
                                           output int leak);
  import "DPI-C" function int zqm_boxplus(input int a, input int b);
  import "DPI-C" function int zqm_detector_entry(input int cur_value, input int cur_erased,
                                                 input int cur_leak, input int prev_value,
                                                 input int prev_erased);
  import "DPI-C" function int zqm_measurement_entry(input int value, input int erased,
                                                    input int leak);
  import "DPI-C" function int unsigned zqm_frame_header(input int kind, input int count,
                                                        input int round);
  import "DPI-C" function real zqm_llr_double(input int unsigned words[12], input int i,
                                              input int q);

  // ACCURACY AND DUMP
  import "DPI-C" function int zqm_accuracy_check(input int unsigned words[12], input int i,
                                                 input int q, input int llr_hw);
  import "DPI-C" function int zqm_accuracy_summary();
  import "DPI-C" function void zqm_accuracy_reset();
  import "DPI-C" function real zqm_accuracy_worst();
  import "DPI-C" function int zqm_dump_open(input string path);
  import "DPI-C" function int zqm_dump_shot(input int channel, input int unsigned words[12],
                                            input int i, input int q, input int llr_hw,
                                            input int hard_hw);
  import "DPI-C" function void zqm_dump_close();

  // GENERATOR
  import "DPI-C" function int zqm_gen_channel(input longint unsigned seed, input int channel,
                                              input int nstates, input real cond,
                                              output int unsigned words[12]);
  import "DPI-C" function int zqm_gen_shot(input int channel, output int i, output int q,
                                           output int prepared_state);
  import "DPI-C" function int zqm_gen_wide_point(input int channel, output int i, output int q);

  // BLOCK MODEL
  import "DPI-C" function void zqm_reset();
  import "DPI-C" function int zqm_write_map(input int channel, input int unsigned word);
  import "DPI-C" function int unsigned zqm_map_counts();
  import "DPI-C" function int zqm_enable_allowed();
  import "DPI-C" function void zqm_set_static(input int unsigned timeout, input int unsigned depth,
                                              input int unsigned round_start);
  import "DPI-C" function void zqm_restart();
  import "DPI-C" function void zqm_clear_counters();
  import "DPI-C" function void zqm_write_param_window(input int shadow_bank, input int channel,
                                                      input int state, input int word,
                                                      input int unsigned value);
  import "DPI-C" function int unsigned zqm_read_param(input int bank, input int channel,
                                                      input int state, input int word);
  import "DPI-C" function void zqm_swap_write(input longint unsigned accept_cycle);
  import "DPI-C" function int zqm_swap_requested(input int unsigned r_swap,
                                                 input longint unsigned accept_cycle,
                                                 input longint unsigned response_cycle);
  import "DPI-C" function int zqm_swap_refused();
  import "DPI-C" function void zqm_cycle(input longint unsigned cycle);
  import "DPI-C" function void zqm_dut_erasure(input int erasure);
  import "DPI-C" function int zqm_point(
      input longint unsigned cycle, input longint unsigned tdata, input int dut_status,
      input int dut_bank, output int status, output int llr, output int hard, output int leak,
      output int erasure, output int qubit, output int unsigned shot, output int bank_mask,
      output int ambiguous);
  import "DPI-C" function int zqm_beat(input longint unsigned tdata, input int tlast);
  import "DPI-C" function void zqm_out_cycle(input longint unsigned cycle, input int tvalid,
                                             input longint unsigned seen);
  import "DPI-C" function void zqm_depth_summary(output longint emitted, output longint dropped,
                                                 output longint permitted,
                                                 output longint emitted_slack,
                                                 output longint dropped_slack);
  import "DPI-C" function void zqm_queue_summary(output longint checked, output longint slack);
  import "DPI-C" function longint zqm_counter_events(input int index,
                                                    input longint unsigned from,
                                                    input longint unsigned to,
                                                    output longint hi);
  import "DPI-C" function int zqm_finish();
  import "DPI-C" function longint zqm_expected_counter(input int index);
  import "DPI-C" function int zqm_counter_check(input int index, input int unsigned value);
  import "DPI-C" function int zqm_errors();
  import "DPI-C" function string zqm_last_error();
  import "DPI-C" function void zqm_set_verbose(input int verbose);

  // RECEIVED FRAME
  class tb_frame;
    int kind;
    int count;
    logic [15:0] round;
    logic [15:0] last;  // gap frames only
    int rounds;  // gap frames only, as counted in the frame
    logic [15:0] entries[$];
    longint unsigned end_cycle;
  endclass

  // NORMAL RECORDS OF ONE ROUND, AS MEASUREMENT ENTRIES BY FRAME POSITION
  class tb_round_recs;
    logic [15:0] entry[int];
    int unsigned generation;  // resynchronisations seen before its records
  endclass

  // FEEDBACK RECORD WITH ITS POINT
  typedef struct packed {
    zq_pkg::zq_feedback_t record;
    logic [63:0] accepted;
    zq_pkg::zq_point_t point;
  } fb_log_t;

  // POINT TDATA
  function automatic logic [63:0] make_point(input int channel, input logic [15:0] round,
                                             input bit final_round, input int i, input int q,
                                             input int prepared = 3);
    zq_pkg::zq_point_t point;
    point = '0;
    point.i = 16'(i);
    point.q = 16'(q);
    point.channel = 8'(channel);
    point.round = round;
    point.final_round = final_round;
    point.prepared = 2'(prepared);
    point.reserved = 5'($urandom);
    return point;
  endfunction

endpackage
