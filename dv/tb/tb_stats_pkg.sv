// Statistics model imports and register addresses of the top-level testbench.
package tb_stats_pkg;

  // REGISTERS
  localparam int StatsFirstCounter = 16;  // CNT_STAT_OVERFLOW, then CNT_STAT_SKIPPED
  localparam logic [15:0] StatsCntOverflow = 16'h0080;
  localparam logic [15:0] StatsCntSkipped = 16'h0084;
  localparam logic [15:0] StatsCtrl = 16'h0100;
  localparam logic [15:0] StatsStatus = 16'h0104;
  localparam logic [15:0] StatsHistSelect = 16'h0108;
  localparam logic [15:0] StatsHistOffset = 16'h010C;
  localparam logic [15:0] StatsHistShift = 16'h0110;
  localparam logic [15:0] StatsCaptureCtrl = 16'h0114;
  localparam logic [15:0] StatsCaptureStatus = 16'h0118;
  localparam logic [15:0] StatsMomentSelect = 16'h0120;
  localparam logic [15:0] StatsMomentBase = 16'h0140;
  localparam logic [15:0] StatsHistBase = 16'h8000;
  localparam logic [15:0] StatsCaptureBase = 16'hC000;

  localparam int StatsEntries = 768;
  localparam int StatsMomentWords = 9216;
  localparam int StatsBins = 4096;
  localparam int StatsCaptureDepth = 1024;

  // MODEL
  import "DPI-C" function void zqs_reset();
  import "DPI-C" function void zqs_record(
      input longint unsigned fb_cycle, input int channel, input int i, input int q,
      input int prepared, input int status, input int round, input int llr, input int hard,
      input int leak, input int erasure, input int bank, input longint unsigned timestamp);
  import "DPI-C" function int zqs_tick(input longint unsigned now);
  import "DPI-C" function int zqs_write(input longint unsigned b_cycle, input int addr,
                                        input int unsigned data, input int strb,
                                        input int dut_resp, output int counted);
  import "DPI-C" function int zqs_read(input longint unsigned issue_cycle,
                                       input longint unsigned r_cycle, input int addr,
                                       input int unsigned data, input int dut_resp,
                                       output int counted);
  import "DPI-C" function void zqs_clear_counters(input longint unsigned accept_cycle,
                                                  input longint unsigned response_cycle);
  import "DPI-C" function int zqs_check_moments(input int unsigned words[9216]);
  import "DPI-C" function int zqs_check_hist(input int unsigned counts[4096]);
  import "DPI-C" function int unsigned zqs_moment_word(input int channel, input int state,
                                                       input int k);
  import "DPI-C" function int unsigned zqs_bin(input int bin);
  import "DPI-C" function int zqs_counter_check(input int index, input int unsigned value);
  import "DPI-C" function longint zqs_counter_lo(input int index);
  import "DPI-C" function longint zqs_counter_hi(input int index);
  import "DPI-C" function int zqs_frozen();
  import "DPI-C" function int zqs_capture_count();
  import "DPI-C" function int zqs_capture_running();
  import "DPI-C" function int unsigned zqs_capture_word(input int n, input int w);
  import "DPI-C" function longint zqs_labelled();
  import "DPI-C" function longint zqs_hist_taken();
  import "DPI-C" function int zqs_ambiguous();
  import "DPI-C" function longint zqs_settled();
  import "DPI-C" function int zqs_pending_checks();
  import "DPI-C" function int zqs_errors();
  import "DPI-C" function string zqs_last_error();

endpackage
