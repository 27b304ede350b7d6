// Model imports and shared types of the ADC top-level testbench.
package tb_adc_pkg;
  import zq_pkg::*;

  localparam int Feedlines = ZqFeedlines;
  localparam int Tones = ZqTones;
  localparam int Channels = ZqAdcChannels;
  localparam int Banks = 2;
  localparam int Words = 12;

  // REGISTERS THE PACKAGE DOES NOT NAME
  localparam logic [15:0] RegVersion = 16'h0030;
  localparam logic [31:0] VersionValue = 32'h0000_0100;
  localparam logic [15:0] RegOutOfStep = 16'h0228;
  localparam int OutOfStepLeads = 16;

  // FIRMWARE SET-UP
  typedef struct {
    longint unsigned seed;
    int decim[Feedlines];  // FEEDLINE of each feedline
    int boxcars[Feedlines];
    int align[Feedlines];
    int unsigned freq[Channels];  // per channel 8f + t
    int unsigned phase[Channels];
    logic [31:0] map[Channels];  // CHANNEL_MAP words, 0 disabled
    int nstates;  // 2, 3, or 0 for 2 or 3 per channel at random
    real cond_max;  // condition numbers drawn from 1 to cond_max
    int kernel_len[Banks][Feedlines];
    int out_shift[Banks][Channels];  // -1: a shift that fits the window length
    int kernel_mode;  // 0 flat taps, 1 flat with a random spread
    bit same_banks;  // 0: the banks get different mixtures and taps
    real gain;  // tone amplitude, trace units to ADC LSB
    real noise;  // ADC noise sigma in LSB
    int unsigned timeout;
    int unsigned depth;
    logic [15:0] round_start;
    bit enable;
  } zq_adc_setup_t;

  // LOGS
  typedef struct {
    int f;
    longint unsigned cycle;
    zq_feedback_t rec;
  } env_fb_entry_t;

  typedef struct {
    int kind;
    logic [15:0] round;
    logic [15:0] last;
    int rounds;
    int count;
    longint unsigned cycle;
    logic [15:0] entries[$];  // a detector frame's entries, padding included
  } env_frame_entry_t;

  // a feedback record on its way through the merge
  typedef struct {
    zq_feedback_t rec;
    bit known;  // the model matched it, so its I, Q and label are known
    int i;
    int q;
    int prepared;
  } env_merge_entry_t;

  typedef struct {
    int f;
    longint unsigned cycle;
    zq_trigger_t trig;
    longint unsigned s;
    bit overrun;
  } env_trig_entry_t;

  // A TRIGGER QUEUED IN THE DRIVER
  typedef struct {
    zq_trigger_t trig;
    longint unsigned at;
  } env_pending_t;

  // UNIT FUNCTIONS
  import "DPI-C" function int zqm_classify(
    input int unsigned words[12],
    input int i,
    input int q,
    output int leak
  );
  import "DPI-C" function int zqm_gen_channel(
    input longint unsigned seed,
    input int channel,
    input int nstates,
    input real cond,
    output int unsigned words[12]
  );
  import "DPI-C" function real zqm_llr_double(
    input int unsigned words[12],
    input int i,
    input int q
  );
  import "DPI-C" function int zqm_detector_entry(
    input int cur_value,
    input int cur_erased,
    input int cur_leak,
    input int prev_value,
    input int prev_erased
  );
  import "DPI-C" function int zqm_measurement_entry(
    input int value,
    input int erased,
    input int leak
  );
  import "DPI-C" function int zqm_accuracy_summary();
  import "DPI-C" function void zqm_accuracy_reset();

  // ADC BLOCK MODEL
  import "DPI-C" function void zqma_reset();
  import "DPI-C" function void zqma_set_verbose(input int verbose);
  import "DPI-C" function int zqma_errors();
  import "DPI-C" function string zqma_last_error();
  import "DPI-C" function void zqma_set_timer_delay(input int delay);
  import "DPI-C" function void zqma_set_old_rules(input int old_rules);
  import "DPI-C" function int zqma_room(input int f);
  import "DPI-C" function int zqma_room_seen(
    input int f,
    input int ready,
    input int low_is_error
  );
  import "DPI-C" function int zqma_swap_x(output longint unsigned x);
  import "DPI-C" function void zqma_gen_noise(
    input longint unsigned seed,
    input real gain,
    input real noise
  );
  import "DPI-C" function int zqma_write_map(
    input int channel,
    input int unsigned word
  );
  import "DPI-C" function int zqma_map_collides(
    input int channel,
    input int unsigned word
  );
  import "DPI-C" function int zqma_enable_allowed();
  import "DPI-C" function int zqma_write_feedline(
    input int f,
    input int unsigned word
  );
  import "DPI-C" function int zqma_write_timeout(input int unsigned value);
  import "DPI-C" function int zqma_write_depth(input int unsigned value);
  import "DPI-C" function void zqma_write_round_start(input int unsigned value);
  import "DPI-C" function void zqma_write_freq(
    input int channel,
    input int unsigned value
  );
  import "DPI-C" function void zqma_write_phase(
    input int channel,
    input int unsigned value
  );
  import "DPI-C" function int zqma_write_kernel_len(
    input int f,
    input int unsigned value
  );
  import "DPI-C" function int zqma_write_out_shift(
    input int channel,
    input int unsigned value
  );
  import "DPI-C" function void zqma_write_tap(
    input int f,
    input int tap,
    input int tone,
    input int unsigned wdata
  );
  import "DPI-C" function void zqma_write_param(
    input int channel,
    input int state,
    input int word,
    input int unsigned value
  );
  import "DPI-C" function int unsigned zqma_read_reg(
    input int addr,
    output int known
  );
  import "DPI-C" function void zqma_out_of_step_clear(
    input int mask,
    input longint unsigned a,
    input longint unsigned b
  );
  import "DPI-C" function int zqma_out_of_step_read(
    input longint unsigned r,
    input int unsigned value
  );
  import "DPI-C" function void zqma_out_of_step_bounds(
    input longint unsigned r,
    output int maybe,
    output int sure
  );
  import "DPI-C" function int zqma_param_words(
    input int bank,
    input int channel,
    output int unsigned words[12]
  );
  import "DPI-C" function void zqma_restart();
  import "DPI-C" function void zqma_enable(input int on);
  import "DPI-C" function void zqma_clear_counters();
  import "DPI-C" function void zqma_swap_write(input longint unsigned cycle);
  import "DPI-C" function int zqma_swap_response(input longint unsigned response_cycle);
  import "DPI-C" function int zqma_swap_resolve(
    input int unsigned r_swap,
    input longint unsigned response_cycle
  );
  import "DPI-C" function void zqma_swap_refused();
  import "DPI-C" function int zqma_swap_pending();
  import "DPI-C" function int zqma_active_bank();
  import "DPI-C" function int zqma_swap_seen(
    input longint unsigned cycle,
    input int pending
  );
  import "DPI-C" function void zqma_step(input longint unsigned cycle);
  import "DPI-C" function int zqma_trigger(
    input int f,
    input longint unsigned cycle,
    input int lane,
    input int mask,
    input int round,
    input int final_round,
    input int prepared
  );
  import "DPI-C" function void zqma_sample_word(
    input int f,
    input longint unsigned cycle,
    output int x[4]
  );
  import "DPI-C" function int zqma_feedback(
    input int f,
    input longint unsigned cycle,
    input int valid,
    input int channel,
    input int qubit,
    input int round,
    input int unsigned shot,
    input longint unsigned timestamp,
    input int status,
    input int llr,
    input int hard,
    input int leak,
    input int erasure,
    input int bank
  );
  import "DPI-C" function int zqma_beat(
    input longint unsigned cycle,
    input longint unsigned tdata,
    input int tlast
  );
  import "DPI-C" function int zqma_last_generation(output int bank_open);
  import "DPI-C" function int zqma_outstanding();
  import "DPI-C" function int zqma_frames_left();
  import "DPI-C" function longint zqma_counter(
    input int index,
    output longint hi
  );
  import "DPI-C" function int zqma_counter_seen(
    input int index,
    input longint value
  );
  import "DPI-C" function int zqma_check_run();
  import "DPI-C" function int zqma_finish();
  import "DPI-C" function void zqma_summary();
  import "DPI-C" function int zqma_merge_leaving();
  import "DPI-C" function int zqma_last_record(
    output int channel,
    output int i,
    output int q,
    output int prepared,
    output int bank
  );

  // STATISTICS MODEL
  localparam int StatsMomentWords = 9216;
  localparam int StatsBins = 4096;
  localparam int StatsCaptureDepth = 1024;

  import "DPI-C" function void zqs_set_channels(input int channels);
  import "DPI-C" function void zqs_reset();
  import "DPI-C" function void zqs_record(
    input longint unsigned fb_cycle,
    input int channel,
    input int i,
    input int q,
    input int prepared,
    input int status,
    input int round,
    input int llr,
    input int hard,
    input int leak,
    input int erasure,
    input int bank,
    input longint unsigned timestamp
  );
  import "DPI-C" function int zqs_tick(input longint unsigned now);
  import "DPI-C" function int zqs_write(
    input longint unsigned b_cycle,
    input int addr,
    input int unsigned data,
    input int strb,
    input int dut_resp,
    output int counted
  );
  import "DPI-C" function int zqs_read(
    input longint unsigned issue_cycle,
    input longint unsigned r_cycle,
    input int addr,
    input int unsigned data,
    input int dut_resp,
    output int counted
  );
  import "DPI-C" function void zqs_clear_counters(
    input longint unsigned accept_cycle,
    input longint unsigned response_cycle
  );
  import "DPI-C" function int zqs_check_moments(input int unsigned words[9216]);
  import "DPI-C" function int zqs_check_hist(input int unsigned counts[4096]);
  import "DPI-C" function int unsigned zqs_moment_word(
    input int channel,
    input int state,
    input int k
  );
  import "DPI-C" function int zqs_counter_check(
    input int index,
    input int unsigned value
  );
  import "DPI-C" function longint zqs_counter_lo(input int index);
  import "DPI-C" function longint zqs_counter_hi(input int index);
  import "DPI-C" function int zqs_frozen();
  import "DPI-C" function longint zqs_labelled();
  import "DPI-C" function int zqs_capture_count();
  import "DPI-C" function int zqs_capture_running();
  import "DPI-C" function int unsigned zqs_capture_word(
    input int n,
    input int w
  );
  import "DPI-C" function int zqs_errors();
  import "DPI-C" function string zqs_last_error();

endpackage
