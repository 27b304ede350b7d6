// Shared configuration, record and bus types of Zapateado-QRD.
package zq_pkg;

  // CONFIGURATION
  typedef enum logic [7:0] {
    ZqBuildIq  = 8'd0,
    ZqBuildAdc = 8'd1
  } zq_build_e;

  typedef struct packed {
    zq_build_e   build;
    int unsigned channels;
    int unsigned lanes;
    int unsigned open_rounds;
    int unsigned held_rounds;
    int unsigned round_slots;
    int unsigned frame_positions;  // entries of one round slot, four to a word
    int unsigned max_depth;
    int unsigned out_fifo_depth;
  } zq_cfg_t;

  localparam zq_cfg_t ZqCfgIq = '{
      build: ZqBuildIq,
      channels: 256,
      lanes: 1,
      open_rounds: 16,
      held_rounds: 32,
      round_slots: 128,
      frame_positions: 256,
      max_depth: 16,
      out_fifo_depth: 128
  };

  localparam zq_cfg_t ZqCfgAdc = '{
      build: ZqBuildAdc,
      channels: 32,
      lanes: 4,
      open_rounds: 16,
      held_rounds: 32,
      round_slots: 128,
      frame_positions: 256,
      max_depth: 16,
      out_fifo_depth: 128
  };

  // FIELD WIDTHS
  localparam int unsigned ZqSampleW = 16;
  localparam int unsigned ZqChannelW = 8;
  localparam int unsigned ZqQubitW = 8;
  localparam int unsigned ZqIndexW = 8;
  localparam int unsigned ZqPosW = 8;
  localparam int unsigned ZqCountW = 9;
  localparam int unsigned ZqRoundW = 16;
  localparam int unsigned ZqShotW = 32;
  localparam int unsigned ZqTimeW = 64;
  localparam int unsigned ZqLlrW = 8;
  localparam int unsigned ZqPrepW = 2;
  localparam int unsigned ZqStates = 3;
  localparam int unsigned ZqTimeoutW = 24;
  localparam int unsigned ZqDepthW = 5;
  localparam int unsigned ZqSlotW = 7;
  localparam int unsigned ZqGenW = 12;

  localparam logic signed [ZqLlrW-1:0] ZqLlrMax = 8'sd127;
  localparam logic signed [ZqLlrW-1:0] ZqLlrMin = -8'sd127;

  typedef logic [ZqRoundW-1:0] zq_round_t;
  typedef logic signed [ZqSampleW-1:0] zq_sample_t;
  typedef logic signed [ZqLlrW-1:0] zq_llr_t;
  typedef logic [ZqGenW-1:0] zq_gen_t;

  // RECORD STATUS
  typedef enum logic [2:0] {
    ZqStNormal     = 3'd0,
    ZqStDuplicate  = 3'd1,
    ZqStLate       = 3'd2,
    ZqStOutOfRange = 3'd3,
    ZqStUnmapped   = 3'd4,
    ZqStExtra      = 3'd5,
    ZqStOverrun    = 3'd6
  } zq_status_e;

  typedef enum logic {
    ZqRoleCheck = 1'b0,
    ZqRoleData  = 1'b1
  } zq_role_e;

  // AXI4-LITE
  localparam int unsigned ZqAxilAddrW = 16;
  localparam int unsigned ZqAxilDataW = 32;
  localparam logic [1:0] ZqRespOkay = 2'b00;
  localparam logic [1:0] ZqRespSlverr = 2'b10;

  typedef struct packed {
    logic                   aw_valid;
    logic [ZqAxilAddrW-1:0] aw_addr;
    logic [2:0]             aw_prot;
    logic                   w_valid;
    logic [ZqAxilDataW-1:0] w_data;
    logic [3:0]             w_strb;
    logic                   b_ready;
    logic                   ar_valid;
    logic [ZqAxilAddrW-1:0] ar_addr;
    logic [2:0]             ar_prot;
    logic                   r_ready;
  } zq_axil_req_t;

  typedef struct packed {
    logic                   aw_ready;
    logic                   w_ready;
    logic                   b_valid;
    logic [1:0]             b_resp;
    logic                   ar_ready;
    logic                   r_valid;
    logic [ZqAxilDataW-1:0] r_data;
    logic [1:0]             r_resp;
  } zq_axil_rsp_t;

  // AXI4-STREAM
  localparam int unsigned ZqAxisDataW = 64;

  typedef struct packed {
    logic                   tvalid;
    logic [ZqAxisDataW-1:0] tdata;
    logic                   tlast;
  } zq_axis_req_t;

  typedef struct packed {logic tready;} zq_axis_rsp_t;

  // INPUT POINT, TDATA LAYOUT
  typedef struct packed {
    logic [4:0]            reserved;
    logic [ZqPrepW-1:0]    prepared;
    logic                  final_round;
    zq_round_t             round;
    logic [ZqChannelW-1:0] channel;
    zq_sample_t            q;
    zq_sample_t            i;
  } zq_point_t;

  // CHANNEL MAP ENTRY, REGISTER LAYOUT
  typedef struct packed {
    logic                enable;
    logic [13:0]         reserved;
    zq_role_e            role;
    logic [ZqIndexW-1:0] index;
    logic [ZqQubitW-1:0] qubit;
  } zq_map_entry_t;

  // PARAMETER ENTRY OF ONE STATE, 128 BITS
  typedef struct packed {
    logic [11:0]        field_b;
    logic signed [19:0] k;
    logic [10:0]        field_a;
    logic [4:0]         shift;
    logic signed [15:0] m22;
    logic signed [15:0] m21;
    logic signed [15:0] m11;
    logic signed [15:0] mu_q;
    logic signed [15:0] mu_i;
  } zq_state_param_t;

  localparam int unsigned ZqParamW = $bits(zq_state_param_t);

  typedef struct packed {
    logic [9:0]         llr_scale;
    logic signed [11:0] leak_threshold;
    logic [2:0]         bit_value;
    logic               leak_enable;
    logic               three_states;
  } zq_chan_param_t;

  typedef struct packed {
    zq_chan_param_t  chan;
    zq_state_param_t s2;
    zq_state_param_t s1;
    zq_state_param_t s0;
  } zq_param_set_t;

  // Channel fields in the spare bits of the state entries
  localparam int unsigned ZqThreeStatesBit = 0;
  localparam int unsigned ZqLeakEnableBit = 1;
  localparam int unsigned ZqBitValueLsb = 2;

  // parameter set of a channel from its three state entries, as both bank kinds store them
  function automatic zq_param_set_t param_set_unpack(zq_state_param_t s0, zq_state_param_t s1,
                                                     zq_state_param_t s2);
    zq_param_set_t set;
    set.s0 = s0;
    set.s1 = s1;
    set.s2 = s2;
    set.chan.three_states = s0.field_a[ZqThreeStatesBit];
    set.chan.leak_enable = s0.field_a[ZqLeakEnableBit];
    set.chan.bit_value = s0.field_a[ZqBitValueLsb+:ZqStates];
    set.chan.llr_scale = s0.field_b[$bits(set.chan.llr_scale)-1:0];
    set.chan.leak_threshold = s2.field_b;
    return set;
  endfunction

  // SHOT TAGGER: A POINT WITH ITS CHANNEL MAP ENTRY, AND ITS ROUND'S DISTANCES TO THE WINDOW
  typedef struct packed {
    zq_point_t           point;
    logic                mapped;
    zq_role_e            role;
    logic [ZqQubitW-1:0] qubit;
    logic [ZqPosW-1:0]   position;
    logic [ZqShotW-1:0]  shot;
    logic [ZqTimeW-1:0]  timestamp;
    logic                bank;         // ADC build: bank chosen at trigger acceptance
    logic                swap_late;    // ADC build: trigger swap-late at acceptance
    logic                overrun;      // ADC build: entry of an OVERRUN trigger
    logic                far_trigger;  // ADC build: trigger out of range at acceptance
    logic                lead;         // first mapped entry of its trigger
  } zq_tag_entry_t;

  // Taken in the lookup stage, a stage ahead of the read stage that uses them.
  typedef struct packed {
    zq_round_t base;             // to the window base
    zq_round_t base_ahead;       // to the window base + 1
    zq_round_t base_ahead2;      // to the window base + 2
    zq_round_t decide;           // to the deciding round + 1
    zq_round_t decide_ahead;     // to the deciding round + 2
    zq_round_t next;             // to the next round to open
    zq_round_t last;             // to the round deciding next cycle, + 1
    logic      last_same;
    logic      same_group_last;  // the round deciding next cycle is of the same channel group
    logic      chain_stored;
    logic      chain_last;
  } zq_tag_distance_t;

  // TAGGED RECORD, TAGGER TO LANE
  typedef struct packed {
    zq_sample_t            i;
    zq_sample_t            q;
    logic [ZqChannelW-1:0] channel;
    logic [ZqQubitW-1:0]   qubit;
    zq_role_e              role;
    logic [ZqPosW-1:0]     position;
    zq_round_t             round;
    logic                  final_round;
    logic [ZqPrepW-1:0]    prepared;
    logic [ZqShotW-1:0]    shot;
    logic [ZqTimeW-1:0]    timestamp;
    zq_status_e            status;
    logic                  bank;
    logic                  overrun;      // entry of an OVERRUN trigger, ADC build
    logic                  in_frame;     // fills its frame position
    logic                  swap_late;    // not classified, its round is behind a pending swap
    zq_gen_t               generation;
    logic [ZqSlotW-1:0]    slot;
  } zq_record_t;

  // CLASSIFIED RECORD, LANE TO FEEDBACK AND ASSEMBLER
  typedef struct packed {
    zq_record_t rec;
    zq_llr_t    llr;
    logic       hard;
    logic       leak;
    logic       erasure;
  } zq_result_t;

  // FEEDBACK PORT
  typedef struct packed {
    logic                  valid;
    logic [ZqChannelW-1:0] channel;
    logic [ZqQubitW-1:0]   qubit;
    zq_round_t             round;
    logic [ZqShotW-1:0]    shot;
    logic [ZqTimeW-1:0]    timestamp;
    zq_status_e            status;
    zq_llr_t               llr;
    logic                  hard;
    logic                  leak;
    logic                  erasure;
    logic                  bank;
  } zq_feedback_t;

  // ROUND HANDOVER, TAGGER TO ASSEMBLER
  typedef enum logic {
    ZqCloseRound = 1'b0,
    ZqCloseSkip  = 1'b1
  } zq_close_kind_e;

  typedef struct packed {
    zq_close_kind_e      kind;
    logic [ZqSlotW-1:0]  slot;         // round slot of a closed round
    zq_round_t           round;        // closed round, or first skipped round
    zq_round_t           last;         // last skipped round
    logic                final_round;
    logic [ZqCountW-1:0] arrived;      // records counted into the frame
    zq_gen_t             generation;   // generation of the round's records
  } zq_close_t;

  // FRAME ENTRY AND HEADER
  typedef struct packed {
    logic [5:0] reserved;
    logic       leak;
    logic       erasure;
    zq_llr_t    value;
  } zq_entry_t;

  typedef enum logic [1:0] {
    ZqFrameDetector = 2'd0,
    ZqFrameFinal    = 2'd1,
    ZqFrameGap      = 2'd2
  } zq_frame_kind_e;

  typedef struct packed {
    zq_round_t           round;
    logic [4:0]          reserved;
    logic [ZqCountW-1:0] count;
    zq_frame_kind_e      kind;
  } zq_header_t;

  // REGISTER ADDRESSES
  localparam logic [ZqAxilAddrW-1:0] ZqRegId = 16'h0000;
  localparam logic [ZqAxilAddrW-1:0] ZqRegBuild = 16'h0004;
  localparam logic [ZqAxilAddrW-1:0] ZqRegCtrl = 16'h0008;
  localparam logic [ZqAxilAddrW-1:0] ZqRegStatus = 16'h000C;
  localparam logic [ZqAxilAddrW-1:0] ZqRegSwap = 16'h0010;
  localparam logic [ZqAxilAddrW-1:0] ZqRegRSwap = 16'h0014;
  localparam logic [ZqAxilAddrW-1:0] ZqRegRoundStart = 16'h0018;
  localparam logic [ZqAxilAddrW-1:0] ZqRegTimeout = 16'h001C;
  localparam logic [ZqAxilAddrW-1:0] ZqRegDepth = 16'h0020;
  localparam logic [ZqAxilAddrW-1:0] ZqRegMapCounts = 16'h0024;
  localparam logic [ZqAxilAddrW-1:0] ZqRegWindow = 16'h0028;
  localparam logic [ZqAxilAddrW-1:0] ZqRegFbLatency = 16'h002C;
  localparam logic [ZqAxilAddrW-1:0] ZqRegVersion = 16'h0030;
  localparam logic [ZqAxilAddrW-1:0] ZqRegCounterBase = 16'h0040;
  localparam logic [ZqAxilAddrW-1:0] ZqRegMapBase = 16'h0400;
  localparam logic [ZqAxilAddrW-1:0] ZqRegParamBase = 16'h4000;
  localparam logic [ZqAxilAddrW-1:0] ZqRegStatsCtrl = 16'h0100;
  localparam logic [ZqAxilAddrW-1:0] ZqRegStatsStatus = 16'h0104;
  localparam logic [ZqAxilAddrW-1:0] ZqRegHistSelect = 16'h0108;
  localparam logic [ZqAxilAddrW-1:0] ZqRegHistOffset = 16'h010C;
  localparam logic [ZqAxilAddrW-1:0] ZqRegHistShift = 16'h0110;
  localparam logic [ZqAxilAddrW-1:0] ZqRegCaptureCtrl = 16'h0114;
  localparam logic [ZqAxilAddrW-1:0] ZqRegCaptureStatus = 16'h0118;
  localparam logic [ZqAxilAddrW-1:0] ZqRegMomentSelect = 16'h0120;
  localparam logic [ZqAxilAddrW-1:0] ZqRegMomentBase = 16'h0140;
  localparam logic [ZqAxilAddrW-1:0] ZqRegHistBase = 16'h8000;
  localparam logic [ZqAxilAddrW-1:0] ZqRegCaptureBase = 16'hC000;

  localparam logic [31:0] ZqIdValue = 32'h5A51_5244;
  localparam logic [7:0] ZqVersionMajor = 8'd1;
  localparam logic [7:0] ZqVersionMinor = 8'd0;
  localparam logic [ZqTimeoutW-1:0] ZqTimeoutReset = 24'h01_0000;

  // ERROR AND EVENT COUNTERS, IN REGISTER ORDER FROM ZqRegCounterBase
  typedef enum logic [4:0] {
    ZqCntDuplicate     = 5'd0,
    ZqCntLate          = 5'd1,
    ZqCntOutOfRange    = 5'd2,
    ZqCntUnmapped      = 5'd3,
    ZqCntExtra         = 5'd4,
    ZqCntOverrun       = 5'd5,
    ZqCntTimeout       = 5'd6,
    ZqCntLeak          = 5'd7,
    ZqCntResync        = 5'd8,
    ZqCntSkippedRounds = 5'd9,
    ZqCntFrames        = 5'd10,
    ZqCntGapFrames     = 5'd11,
    ZqCntDroppedRounds = 5'd12,
    ZqCntDiscarded     = 5'd13,
    ZqCntRefused       = 5'd14,
    ZqCntSwaps         = 5'd15,
    ZqCntStatOverflow  = 5'd16,
    ZqCntStatSkipped   = 5'd17
  } zq_counter_e;

  localparam int unsigned ZqCounters = 18;

  typedef logic [15:0] zq_inc_t;
  typedef zq_inc_t [ZqCounters-1:0] zq_counter_inc_t;

  // CALIBRATION STATISTICS
  localparam int unsigned ZqMomentFields = 6;
  localparam int unsigned ZqMomentW = 48;
  localparam int unsigned ZqMomentEntryW = ZqMomentFields * ZqMomentW;
  localparam int unsigned ZqMomentWords = 2 * ZqMomentFields;  // snapshot words
  localparam int unsigned ZqHistAxisW = 6;  // 64 bins per axis
  localparam int unsigned ZqHistBinW = 2 * ZqHistAxisW;
  localparam int unsigned ZqHistBins = 2 ** ZqHistBinW;
  localparam int unsigned ZqHistCountW = 32;
  localparam int unsigned ZqHistShiftW = 4;
  localparam int unsigned ZqCaptureDepth = 1024;
  localparam int unsigned ZqCaptureAddrW = $clog2(ZqCaptureDepth);
  localparam int unsigned ZqCaptureCountW = ZqCaptureAddrW + 1;
  localparam int unsigned ZqCaptureWords = 4;
  localparam logic [ZqPrepW-1:0] ZqStateAny = 2'd3;  // histogram takes every label

  typedef enum logic [2:0] {
    ZqMomCount = 3'd0,
    ZqMomSumI  = 3'd1,
    ZqMomSumQ  = 3'd2,
    ZqMomSumII = 3'd3,
    ZqMomSumQQ = 3'd4,
    ZqMomSumIQ = 3'd5
  } zq_moment_field_e;

  typedef logic [ZqMomentFields-1:0][ZqMomentW-1:0] zq_moment_entry_t;

  // capture record, words 0 to 3 of the capture window without their zero bits
  typedef struct packed {
    logic [31:0]           timestamp;
    logic                  bank;
    zq_llr_t               llr;
    logic                  erasure;
    logic                  leak;
    logic                  hard;
    zq_status_e            status;
    logic [ZqPrepW-1:0]    prepared;
    zq_round_t             round;
    logic [ZqChannelW-1:0] channel;
    zq_sample_t            q;
    zq_sample_t            i;
  } zq_capture_t;

  // settings from the register file, in force for the records of the cycle they are seen
  typedef struct packed {
    logic                    freeze;
    logic                    clear_moments;    // one-cycle start
    logic                    clear_hist;       // one-cycle start
    logic [ZqChannelW-1:0]   hist_channel;
    logic [ZqPrepW-1:0]      hist_state;
    zq_sample_t              offset_i;
    zq_sample_t              offset_q;
    logic [ZqHistShiftW-1:0] shift_i;
    logic [ZqHistShiftW-1:0] shift_q;
    logic                    capture_arm;      // one-cycle start
    logic                    capture_filter;
    logic [ZqChannelW-1:0]   capture_channel;
  } zq_stats_ctrl_t;

  typedef struct packed {
    logic                       clearing_moments;
    logic                       clearing_hist;
    logic                       capture_running;
    logic [ZqCaptureCountW-1:0] capture_count;
  } zq_stats_status_t;

  // firmware reads of the statistics memories, one outstanding
  typedef enum logic [1:0] {
    ZqStatRdMoment  = 2'd0,
    ZqStatRdHist    = 2'd1,
    ZqStatRdCapture = 2'd2
  } zq_stat_rd_e;

  typedef struct packed {
    logic                  req;
    zq_stat_rd_e           target;
    logic [ZqHistBinW-1:0] addr;    // moment entry, bin or capture record
  } zq_stat_rd_req_t;

  typedef struct packed {
    logic                    done;     // one cycle, data valid with it
    zq_moment_entry_t        moment;
    logic [ZqHistCountW-1:0] bin;
    zq_capture_t             capture;
  } zq_stat_rd_rsp_t;

  // ADC FRONT END
  localparam int unsigned ZqFeedlines = 4;
  localparam int unsigned ZqTones = 8;  // tones of one feedline
  localparam int unsigned ZqWordLanes = 4;  // samples per clock
  localparam int unsigned ZqAdcW = 14;
  localparam int unsigned ZqPhaseW = 32;
  localparam int unsigned ZqLoW = 16;
  localparam int unsigned ZqMixW = 16;
  localparam int unsigned ZqBoxW = 22;
  localparam int unsigned ZqTapW = 16;
  localparam int unsigned ZqKernelAccW = 48;
  localparam int unsigned ZqDecimW = 7;  // D, 4 to 64
  localparam int unsigned ZqBoxcarsW = 11;  // B, 1 to 1,200
  localparam int unsigned ZqAlignW = 5;  // 0 to 31 samples
  localparam int unsigned ZqKernelLenW = 9;  // K, 1 to 256
  localparam int unsigned ZqTapAddrW = 8;
  localparam int unsigned ZqOutShiftW = 6;  // 0 to 47
  localparam int unsigned ZqToneW = 3;
  localparam int unsigned ZqTrigQueueDepth = 4;

  localparam int unsigned ZqDecimMin = 4;
  localparam int unsigned ZqDecimMax = 64;
  localparam int unsigned ZqWindowMin = 240;
  localparam int unsigned ZqWindowMax = 4800;
  localparam int unsigned ZqOutShiftMax = 47;

  typedef logic signed [ZqAdcW-1:0] zq_adc_t;
  typedef zq_adc_t [ZqWordLanes-1:0] zq_adc_word_t;  // lane 0 is the earliest sample

  typedef struct packed {
    logic [1:0]         lane;
    logic [ZqTones-1:0] tone_mask;
    zq_round_t          round;
    logic               final_round;
    logic [ZqPrepW-1:0] prepared;
  } zq_trigger_t;

  // accepted trigger, front end to trigger expander
  typedef struct packed {
    zq_trigger_t        trig;
    logic [ZqTimeW-1:0] timestamp;     // first sample of the window, after alignment
    logic               overrun;
    logic               bank;
    logic               swap_late;     // no window, see the swap
    logic               out_of_range;  // out of range at acceptance
  } zq_trig_entry_t;

  // window control of one sample word
  typedef struct packed {
    logic [ZqWordLanes-1:0] lane_valid;  // lane lies inside a window
    logic                   start;
    logic [1:0]             start_lane;
    logic                   close;       // a boxcar ends in this word
    logic [1:0]             close_lane;
    logic [ZqBoxcarsW-1:0]  boxcar;      // index of the closing boxcar in its window
    logic                   last;        // closing boxcar is the window's last
    logic                   bank;        // bank of the window whose boxcar closes
  } zq_word_ctrl_t;

  typedef struct packed {
    logic signed [ZqMixW-1:0] q;
    logic signed [ZqMixW-1:0] i;
  } zq_mix_t;

  typedef zq_mix_t [ZqWordLanes-1:0] zq_mix_lanes_t;
  typedef zq_mix_lanes_t [ZqTones-1:0] zq_mix_word_t;

  typedef struct packed {
    logic signed [ZqBoxW-1:0] q;
    logic signed [ZqBoxW-1:0] i;
  } zq_box_t;

  // closed boxcar of every tone, integrator to kernel filter
  typedef struct packed {
    logic [ZqBoxcarsW-1:0] boxcar;
    logic                  last;
    logic                  bank;
    zq_box_t [ZqTones-1:0] sum;
  } zq_boxcar_t;

  typedef struct packed {
    logic signed [ZqTapW-1:0] q;
    logic signed [ZqTapW-1:0] i;
  } zq_tap_t;

  typedef zq_tap_t [ZqTones-1:0] zq_kernel_word_t;

  typedef struct packed {
    zq_sample_t q;
    zq_sample_t i;
  } zq_iq_t;

  // integrated point of every tone at window end
  typedef struct packed {
    logic                 bank;
    zq_iq_t [ZqTones-1:0] tone;
  } zq_window_result_t;

  // PIPELINE LATENCIES OF THE ADC FRONT END
  // sample word at adc_i to word and control out of the ingress
  localparam int unsigned ZqSampleIngressLatency = 2;
  localparam int unsigned ZqMixerLatency = 5;
  localparam int unsigned ZqIntegratorLatency = 1;
  // window's last sample at adc_i to its result out of the feedline, at most 16
  localparam int unsigned ZqFeLatency = 14;

  // ADC BUILD: TRIGGER PATH, RECORD JOIN AND MERGE
  localparam int unsigned ZqToneCountW = $clog2(ZqTones + 1);
  localparam int unsigned ZqExpWindowDepth = 2;  // window triggers per feedline in the expander
  localparam int unsigned ZqExpOverrunDepth = 8;  // OVERRUN triggers per feedline in the expander
  localparam int unsigned ZqJoinRecordDepth = 16;  // tagged window records per feedline
  localparam int unsigned ZqJoinOverrunDepth = 8;  // OVERRUN records per feedline, also its credit
  localparam int unsigned ZqJoinWindowDepth = 4;  // windows per feedline awaiting their result
  localparam int unsigned ZqMergeDepth = 32;  // records per lane ahead of the merge
  // An OVERRUN record enters its lane only while fewer records of the lane are ahead of the merge
  // output, which leaves room in the merge FIFO for a full window burst.
  localparam int unsigned ZqMergeOverrunLimit = ZqMergeDepth - ZqTones;
  localparam int unsigned ZqInflightW = 10;
  localparam int unsigned ZqAdcTimeoutMargin = 64;  // cycles beyond the longest window

  // information that comes with each tagger entry in the ADC build
  typedef struct packed {
    logic               swap_late;
    logic [ZqTimeW-1:0] timestamp;
    logic               bank;
    logic               overrun;
    logic               out_of_range;  // verdict at trigger acceptance
    logic               lead;          // first enabled tone of its trigger
  } zq_entry_info_t;

  // one accepted window trigger, expander to record join
  typedef struct packed {
    logic [ZqToneCountW-1:0] records;  // tones in the mask
    logic                    bank;
  } zq_window_desc_t;

  // static settings of one feedline
  typedef struct packed {
    logic [ZqDecimW-1:0]   decim;
    logic [ZqBoxcarsW-1:0] boxcars;
    logic [ZqAlignW-1:0]   align;
  } zq_feedline_cfg_t;

  localparam int unsigned ZqAdcChannels = ZqFeedlines * ZqTones;

  // ADC settings from the register file; kernel lengths and output shifts are per bank
  typedef struct packed {
    zq_feedline_cfg_t [ZqFeedlines-1:0]             feedline;
    logic [ZqAdcChannels-1:0][ZqPhaseW-1:0]         freq;
    logic [ZqAdcChannels-1:0][ZqPhaseW-1:0]         phase;
    logic [1:0][ZqFeedlines-1:0][ZqKernelLenW-1:0]  kernel_len;
    logic [1:0][ZqAdcChannels-1:0][ZqOutShiftW-1:0] out_shift;
  } zq_adc_cfg_t;

  // kernel firmware access from the register file, always to the shadow bank
  typedef struct packed {
    logic                  req;
    logic                  we;
    logic [1:0]            feedline;
    logic [ZqTapAddrW-1:0] tap;
    logic [ZqToneW-1:0]    tone;
    zq_tap_t               wdata;
  } zq_kernel_fw_req_t;

  typedef struct packed {
    logic    done;
    zq_tap_t rdata;
  } zq_kernel_fw_rsp_t;

  localparam logic [ZqAxilAddrW-1:0] ZqRegFeedlineBase = 16'h0200;
  localparam logic [ZqAxilAddrW-1:0] ZqRegKernelLenBase = 16'h0210;
  localparam logic [ZqAxilAddrW-1:0] ZqRegKernelSelect = 16'h0220;
  localparam logic [ZqAxilAddrW-1:0] ZqRegKernelData = 16'h0224;
  localparam logic [ZqAxilAddrW-1:0] ZqRegOutOfStep = 16'h0228;
  localparam logic [ZqAxilAddrW-1:0] ZqRegOutShiftBase = 16'h0280;
  localparam logic [ZqAxilAddrW-1:0] ZqRegFreqBase = 16'h0300;
  localparam logic [ZqAxilAddrW-1:0] ZqRegPhaseBase = 16'h0380;
  localparam logic [ZqDecimW-1:0] ZqDecimReset = 7'd4;
  localparam logic [ZqBoxcarsW-1:0] ZqBoxcarsReset = 11'd60;
  localparam int unsigned ZqOutOfStepLeads = 16;  // consecutive stray lead entries of a feedline

  // PIPELINE LATENCIES OF THE IQ BUILD
  localparam int unsigned ZqIngressLatency = 1;
  localparam int unsigned ZqTaggerLatency = 3;
  localparam int unsigned ZqLaneLatency = 19;
  localparam int unsigned ZqFbLatency = ZqIngressLatency + ZqTaggerLatency + ZqLaneLatency + 1;

  // PIPELINE LATENCIES OF THE ADC BUILD
  // window result to its first record at the lane input
  localparam int unsigned ZqJoinLatency = 1;
  // window's last sample at adc_i to the feedback record of its first tone
  localparam int unsigned ZqAdcFbLatency = ZqFeLatency + ZqJoinLatency + ZqLaneLatency + 1;
  localparam int unsigned ZqAdcFbLimit = 48;
  // trigger acceptance to the feedback record of an OVERRUN entry, at most
  localparam int unsigned ZqOverrunFbBound = 1024;

  // SERIAL-NUMBER ROUND ARITHMETIC
  function automatic logic signed [ZqRoundW-1:0] round_diff(zq_round_t a, zq_round_t b);
    return $signed(a - b);
  endfunction

  function automatic logic bank_for_round(logic active_bank, logic swap_pending, zq_round_t r_swap,
                                          zq_round_t round);
    if (swap_pending && round_diff(round, r_swap) >= 0) return !active_bank;
    return active_bank;
  endfunction

  // A record below R_swap once the round condition of the pending swap holds reads no bank.
  function automatic logic swap_late_for_round(logic swap_reached, zq_round_t r_swap,
                                               zq_round_t round);
    return swap_reached && round_diff(round, r_swap) < 0;
  endfunction

  // ROW PRODUCT
  // A product written out as one shifted row of the multiplicand for each bit of the row factor,
  // because synthesis builds a shorter tree from the rows than from a multiply operator. Only the
  // low rows_w bits of rows are read, and where rows_signed is set the top one of them has
  // negative weight. The multiplicand comes sign- or zero-extended as its caller needs, and the
  // caller keeps the low bits of the result it needs, which are exact.
  // A cut between the product and a sum that takes it can keep synthesis from merging the rows
  // into that sum's tree. In the kernel tone it cost about 20 ps, so there the cut follows the sum.
  localparam int unsigned ZqRowsMaxW = 10;
  localparam int unsigned ZqRowProductW = 20;

  function automatic logic signed [ZqRowProductW-1:0] row_product(
      logic [ZqRowsMaxW-1:0] rows, int unsigned rows_w, logic rows_signed,
      logic signed [ZqRowProductW-1:0] multiplicand);
    logic signed [ZqRowProductW-1:0] sum;
    sum = '0;
    for (int unsigned j = 0; j < ZqRowsMaxW; j++) begin
      if (j < rows_w) begin
        if (rows_signed && j == rows_w - 1) begin
          sum -= rows[j] ? (multiplicand <<< j) : '0;
        end else begin
          sum += rows[j] ? (multiplicand <<< j) : '0;
        end
      end
    end
    return sum;
  endfunction

endpackage
