// Unit testbench of the lane with its parameter bank and the feedback register.
module tb_zq_lane;
  import zq_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function int zqm_classify_detail(
    input int unsigned words[12],
    input int i,
    input int q,
    output longint l0,
    output longint l1,
    output longint l2,
    output longint m0,
    output longint m1,
    output longint d,
    output int hard,
    output int leak
  );
  import "DPI-C" function int zqm_gen_channel(
    input longint unsigned seed,
    input int channel,
    input int nstates,
    input real cond,
    output int unsigned words[12]
  );
  import "DPI-C" function int zqm_gen_shot(
    input  int channel,
    output int i,
    output int q,
    output int prepared_state
  );
  import "DPI-C" function int zqm_gen_wide_point(
    input  int channel,
    output int i,
    output int q
  );
  import "DPI-C" function int zqm_accuracy_check(
    input int unsigned words[12],
    input int i,
    input int q,
    input int llr_hw
  );
  import "DPI-C" function int zqm_accuracy_summary();

  localparam int unsigned Latency = ZqLaneLatency;
  localparam int unsigned ParamLatency = 2;
  localparam int unsigned LikelihoodDone = 11;  // cycle of l after the record
  localparam int unsigned Channels = ZqCfgIq.channels;
  localparam int unsigned Banks = 2;
  localparam int unsigned PendingCycles = 300;
  localparam int unsigned RecW = $bits(zq_record_t);

  typedef struct packed {
    logic [7:0]   kind;
    logic [127:0] s0;
    logic [127:0] s1;
    logic [127:0] s2;
    logic [15:0]  i;
    logic [15:0]  q;
    logic [31:0]  l0;
    logic [31:0]  l1;
    logic [31:0]  l2;
    logic [7:0]   llr;
    logic         hard;
    logic         leak;
  } lane_case_t;

  `include "lane_vectors.svh"

  // DUT
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic active_bank = 1'b0;

  logic rec_valid = 1'b0;
  zq_record_t rec = '0;
  logic fw_req = 1'b0;
  logic fw_we = 1'b0;
  logic [ZqChannelW-1:0] fw_channel = '0;
  logic [1:0] fw_state = '0;
  logic [ZqParamW-1:0] fw_wdata = '0;

  logic param_rd_valid, param_rd_bank;
  logic [ZqChannelW-1:0] param_rd_channel;
  zq_param_set_t param;
  logic [ZqParamW-1:0] fw_rdata;
  logic res_valid;
  zq_result_t res;
  logic [1:0] bank_busy;
  logic busy;
  zq_feedback_t fb;

  zq_param_bank u_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_bank_i(active_bank),
      .rd_valid_i   (param_rd_valid),
      .rd_bank_i    (param_rd_bank),
      .rd_channel_i (param_rd_channel),
      .rd_param_o   (param),
      .fw_req_i     (fw_req),
      .fw_we_i      (fw_we),
      .fw_channel_i (fw_channel),
      .fw_state_i   (fw_state),
      .fw_wdata_i   (fw_wdata),
      .fw_rdata_o   (fw_rdata)
  );

  zq_lane u_lane (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rec_valid_i       (rec_valid),
      .rec_i             (rec),
      .param_rd_valid_o  (param_rd_valid),
      .param_rd_bank_o   (param_rd_bank),
      .param_rd_channel_o(param_rd_channel),
      .param_i           (param),
      .res_valid_o       (res_valid),
      .res_o             (res),
      .bank_busy_o       (bank_busy),
      .busy_o            (busy)
  );

  zq_feedback u_feedback (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .res_valid_i(res_valid),
      .res_i      (res),
      .fb_o       (fb)
  );

  always #1 clk_i = !clk_i;

  // MODEL OF THE BANKS
  typedef enum int {
    SrcNone,
    SrcPattern,  // filler of the bank test
    SrcCase,  // a case of lane_vectors.svh
    SrcMixture,  // a fitted mixture of the reference model's generator
    SrcRandom  // random words
  } source_e;

  lane_case_t cases[NumCases];
  logic [ZqParamW-1:0] bank_word[Banks][Channels][ZqStates];
  // Words written since reset. Kept apart from the words, as an X marker reads as 0 in a
  // two-state simulator.
  bit bank_written[Banks][Channels][ZqStates];
  source_e bank_source[Banks][Channels];
  int bank_case[Banks][Channels];

  // FIRMWARE OPERATIONS
  typedef struct {
    bit write;
    int unsigned channel;
    int unsigned state;
    logic [ZqParamW-1:0] data;
  } fw_op_t;

  fw_op_t fw_ops[$];

  // RECORDS IN FLIGHT, BY THE CYCLE THEY ENTERED
  typedef struct {
    zq_record_t rec;
    bit classified;
    source_e source;
    int case_id;
    logic [ZqParamW-1:0] word[ZqStates];
    int unsigned words[12];
    bit s2_known;
    int llr;
    int hard;
    int leak;
    longint l[ZqStates];
  } flight_t;

  flight_t flights[int unsigned];
  logic [ZqParamW-1:0] fw_expect[int unsigned];
  logic fw_expect_bank[int unsigned];
  zq_result_t last_res;
  logic last_res_valid = 1'b0;
  bit case_seen[NumCases];
  int unsigned walk[Banks];
  int unsigned walked[Banks];  // walk steps since the bank became active

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned results = 0, unclassified = 0, fw_reads = 0, param_checks = 0;
  int unsigned case_checks = 0, model_checks = 0, accuracy_checks = 0;
  int unsigned fw_holds = 0, fw_holds_over_writes = 0, fw_holds_over_reads = 0;
  int unsigned kind_count[NumKinds];
  int unsigned llr_max = 0, llr_min = 0, llr_zero = 0, leaks = 0, three_states = 0;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic bit is_classified(zq_status_e status);
    return !(status inside {ZqStUnmapped, ZqStOverrun});
  endfunction

  // CHECKS, ON THE VALUES OF THE CYCLE THAT ENDS
  logic [Latency:0] sent_history = '0;
  logic fw_held_valid = 1'b0;
  logic fw_held_bank;
  logic [ZqParamW-1:0] fw_held;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      check_cycle();
    end
    cycle++;
  end

  task automatic check_cycle();
    logic busy_expect;
    logic [1:0] bank_busy_expect;

    sent_history = {sent_history[Latency-1:0], rec_valid};
    busy_expect  = (sent_history != '0);
    if (busy !== busy_expect) fail($sformatf("busy_o %b, expected %b", busy, busy_expect));
    bank_busy_expect = {2{rec_valid && is_classified(rec.status)}} & {rec.bank, !rec.bank};
    if (bank_busy !== bank_busy_expect) begin
      fail($sformatf("bank_busy_o %b, expected %b", bank_busy, bank_busy_expect));
    end

    // firmware read data, two cycles after the read, then held until the next read
    if (fw_expect.exists(cycle - ParamLatency)) begin
      fw_reads++;
      if (fw_rdata !== fw_expect[cycle-ParamLatency]) begin
        fail($sformatf("fw_rdata_o %h, expected %h", fw_rdata, fw_expect[cycle-ParamLatency]));
      end
      fw_held_valid = 1'b1;
      fw_held = fw_expect[cycle-ParamLatency];
      fw_held_bank = fw_expect_bank[cycle-ParamLatency];
      fw_expect.delete(cycle - ParamLatency);
      fw_expect_bank.delete(cycle - ParamLatency);
    end else if (fw_held_valid) begin
      fw_holds++;
      fw_holds_over_writes += (fw_req && fw_we);
      fw_holds_over_reads += (param_rd_valid && param_rd_bank == fw_held_bank);
      if (fw_rdata !== fw_held) begin
        fail($sformatf("fw_rdata_o %h without a firmware read, held %h", fw_rdata, fw_held));
      end
    end

    if (flights.exists(cycle - ParamLatency)) check_param(flights[cycle-ParamLatency]);
    if (flights.exists(cycle - LikelihoodDone)) check_likelihood(flights[cycle-LikelihoodDone]);

    if (flights.exists(cycle - Latency)) begin
      if (res_valid !== 1'b1) fail("no result after the lane latency");
      else check_result(flights[cycle-Latency]);
      flights.delete(cycle - Latency);
    end else if (res_valid !== 1'b0) begin
      fail("result without a record");
    end

    // feedback register
    if (fb.valid !== last_res_valid) fail("fb_o.valid out of step");
    if (fb.valid === 1'b1) check_feedback();
    last_res = res;
    last_res_valid = res_valid;
  endtask

  function automatic void check_param(flight_t f);
    zq_chan_param_t chan;
    if (!f.classified) return;
    param_checks++;
    if (param.s0 !== f.word[0] || param.s1 !== f.word[1] || (f.s2_known && param.s2 !== f.word[2]))
    begin
      fail($sformatf(
           "channel %0d bank %0d read %h %h %h",
           f.rec.channel,
           f.rec.bank,
           param.s0,
           param.s1,
           param.s2
           ));
    end
    chan.three_states = f.word[0][85];
    chan.leak_enable = f.word[0][86];
    chan.bit_value = f.word[0][89:87];
    chan.llr_scale = f.word[0][125:116];
    chan.leak_threshold = f.word[2][127:116];
    if (param.chan.three_states !== chan.three_states || param.chan.leak_enable !== chan.leak_enable
        || param.chan.bit_value !== chan.bit_value || param.chan.llr_scale !== chan.llr_scale
        || (f.s2_known && param.chan.leak_threshold !== chan.leak_threshold)) begin
      fail($sformatf("channel fields %p, expected %p", param.chan, chan));
    end
  endfunction

  function automatic void check_likelihood(flight_t f);
    logic [31:0] vector_l[ZqStates];
    bit three;
    if (!f.classified) return;
    three = f.word[0][85];

    // model: every used state
    for (int s = 0; s < ZqStates; s++) begin
      if ((s < 2 || (three && f.s2_known)) && u_lane.l[s] !== 32'(f.l[s])) begin
        fail($sformatf("channel %0d l%0d %0d, model %0d", f.rec.channel, s, u_lane.l[s], f.l[s]));
      end
    end

    // vectors: every state whose entry is the case's own
    if (f.source != SrcCase) return;
    vector_l = '{cases[f.case_id].l0, cases[f.case_id].l1, cases[f.case_id].l2};
    for (int s = 0; s < ZqStates; s++) begin
      if ((s < 2 || f.word[2] === cases[f.case_id].s2) && u_lane.l[s] !== vector_l[s]) begin
        fail($sformatf(
             "case %0d l%0d %0d, expected %0d", f.case_id, s, u_lane.l[s], $signed(vector_l[s])));
      end
    end
  endfunction

  function automatic void check_result(flight_t f);
    lane_case_t c;
    int llr;
    results++;
    if (res.rec !== f.rec) fail("record changed in the lane");
    if (!f.classified) begin
      unclassified++;
      if (res.llr !== '0 || res.hard !== 1'b0 || res.leak !== 1'b0 || res.erasure !== 1'b1) begin
        fail($sformatf(
             "unclassified record gave llr %0d hard %b leak %b erasure %b",
             res.llr,
             res.hard,
             res.leak,
             res.erasure
             ));
      end
      return;
    end
    if (res.erasure !== 1'b0) fail("classified record erased");
    if ($isunknown({res.llr, res.hard, res.leak})) begin
      fail("unknown result");
      return;
    end
    llr = int'(res.llr);

    model_checks++;
    if (llr != f.llr || res.hard != 1'(f.hard) || res.leak != 1'(f.leak)) begin
      fail($sformatf(
           "channel %0d: llr %0d hard %b leak %b, model %0d %0d %0d",
           f.rec.channel,
           llr,
           res.hard,
           res.leak,
           f.llr,
           f.hard,
           f.leak
           ));
    end
    llr_max += (llr == 127);
    llr_min += (llr == -127);
    llr_zero += (llr == 0);
    leaks += res.leak;
    three_states += f.word[0][85];

    if (f.source == SrcMixture) begin
      accuracy_checks++;
      void'(zqm_accuracy_check(f.words, int'(f.rec.i), int'(f.rec.q), llr));
    end

    if (f.source != SrcCase) return;
    c = cases[f.case_id];
    case_checks++;
    kind_count[int'(c.kind)]++;
    case_seen[f.case_id] = 1'b1;
    if (res.llr !== c.llr || res.hard !== c.hard || res.leak !== c.leak) begin
      fail($sformatf(
           "case %0d (%s): llr %0d hard %b leak %b, expected %0d %b %b",
           f.case_id,
           KindName[int'(c.kind)],
           llr,
           res.hard,
           res.leak,
           int'($signed(
               c.llr
           )),
           c.hard,
           c.leak
           ));
    end
  endfunction

  function automatic void check_feedback();
    if (fb.channel !== last_res.rec.channel || fb.qubit !== last_res.rec.qubit ||
        fb.round !== last_res.rec.round || fb.shot !== last_res.rec.shot ||
        fb.timestamp !== last_res.rec.timestamp || fb.status !== last_res.rec.status ||
        fb.llr !== last_res.llr || fb.hard !== last_res.hard || fb.leak !== last_res.leak ||
        fb.erasure !== last_res.erasure || fb.bank !== last_res.rec.bank) begin
      fail("fb_o differs from the result of the cycle before");
    end
  endfunction

  // STIMULUS
  function automatic zq_status_e pick_status();
    int unsigned r = $urandom_range(99);
    if (r < 70) return ZqStNormal;
    if (r < 75) return ZqStDuplicate;
    if (r < 80) return ZqStLate;
    if (r < 85) return ZqStOutOfRange;
    if (r < 90) return ZqStExtra;
    if (r < 95) return ZqStUnmapped;
    return ZqStOverrun;
  endfunction

  function automatic zq_sample_t random_sample();
    unique case ($urandom_range(
        7
    ))
      0: return 16'sh7fff;
      1: return 16'sh8000;
      default: return zq_sample_t'($urandom);
    endcase
  endfunction

  // The point of a classified record, and what the model expects of it.
  function automatic void expect_point(ref flight_t f);
    int i, q, prepared;
    longint m0, m1, d;
    f.source = bank_source[f.rec.bank][f.rec.channel];
    f.case_id = bank_case[f.rec.bank][f.rec.channel];
    f.word = bank_word[f.rec.bank][f.rec.channel];
    f.s2_known = bank_written[f.rec.bank][f.rec.channel][2];
    unique case (f.source)
      SrcCase: begin
        f.rec.i = cases[f.case_id].i;
        f.rec.q = cases[f.case_id].q;
      end
      SrcMixture: begin
        if ($urandom_range(3) == 0) void'(zqm_gen_wide_point(int'(f.rec.channel), i, q));
        else void'(zqm_gen_shot(int'(f.rec.channel), i, q, prepared));
        f.rec.i = zq_sample_t'(i);
        f.rec.q = zq_sample_t'(q);
      end
      default: begin
        f.rec.i = random_sample();
        f.rec.q = random_sample();
      end
    endcase
    // An unwritten state 2 of a two-state set never reaches the result.
    for (int s = 0; s < ZqStates; s++) begin
      for (int w = 0; w < 4; w++) begin
        f.words[4*s+w] = (s == 2 && !f.s2_known) ? 0 : f.word[s][32*w+:32];
      end
    end
    f.llr = zqm_classify_detail(f.words, int'(f.rec.i), int'(f.rec.q), f.l[0], f.l[1], f.l[2], m0,
                                m1, d, f.hard, f.leak);
  endfunction

  // One cycle of stimulus: a firmware operation if one is queued, and a record with probability
  // load/100 from a bank allowed to the datapath.
  task automatic drive_cycle(int unsigned load, logic [1:0] allowed);
    flight_t f;
    logic bank;
    int unsigned channel;

    @(negedge clk_i);
    fw_req = 1'b0;
    if (fw_ops.size() != 0) begin
      fw_op_t op = fw_ops.pop_front();
      fw_req = 1'b1;
      fw_we = op.write;
      fw_channel = ZqChannelW'(op.channel);
      fw_state = 2'(op.state);
      fw_wdata = op.write ? op.data : ZqParamW'({$urandom, $urandom, $urandom, $urandom});
      if (op.write) begin
        bank_word[!active_bank][op.channel][op.state] = op.data;
        bank_written[!active_bank][op.channel][op.state] = 1'b1;
      end else begin
        if (!bank_written[!active_bank][op.channel][op.state]) begin
          fail($sformatf("firmware read of channel %0d state %0d, not written since reset",
                         op.channel, op.state));
        end
        fw_expect[cycle] = bank_word[!active_bank][op.channel][op.state];
        fw_expect_bank[cycle] = !active_bank;
      end
    end else begin
      // the qualifiers are don't-care without a request
      fw_we = 1'($urandom);
      fw_channel = ZqChannelW'($urandom);
      fw_state = 2'($urandom);
      fw_wdata = ZqParamW'({$urandom, $urandom, $urandom, $urandom});
    end

    rec_valid = ($urandom_range(99) < load);
    if (!rec_valid) begin
      rec = zq_record_t'(RecW'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom}));
      return;
    end
    f.rec.i = zq_sample_t'($urandom);
    f.rec.q = zq_sample_t'($urandom);
    f.rec.channel = ZqChannelW'($urandom);
    f.rec.qubit = ZqQubitW'($urandom);
    f.rec.role = zq_role_e'($urandom_range(1));
    f.rec.position = ZqPosW'($urandom);
    f.rec.round = zq_round_t'($urandom);
    f.rec.final_round = 1'($urandom);
    f.rec.prepared = ZqPrepW'($urandom);
    f.rec.shot = $urandom;
    f.rec.timestamp = {$urandom, $urandom};
    f.rec.status = pick_status();
    f.rec.bank = 1'($urandom);
    f.rec.swap_late = 1'b0;

    f.classified = is_classified(f.rec.status);
    if (f.classified) begin
      // A bank the datapath may read and a loaded channel. Most records walk the bank, so that
      // every channel is read.
      bank = allowed[1] && (!allowed[0] || 1'($urandom)) ? 1'b1 : 1'b0;
      channel = $urandom_range(Channels - 1);
      if ($urandom_range(3) != 0) begin
        for (int unsigned tries = 0; tries < Channels; tries++) begin
          channel = walk[bank];
          walk[bank] = (walk[bank] + 1) % Channels;
          walked[bank]++;
          if (bank_source[bank][channel] != SrcNone) break;
        end
      end
      f.rec.bank = bank;
      f.rec.channel = ZqChannelW'(channel);
      // never read a channel that was not loaded
      if (bank_source[bank][channel] == SrcNone) begin
        f.rec.status = ZqStUnmapped;
        f.classified = 1'b0;
      end else begin
        expect_point(f);
      end
    end
    rec = f.rec;
    flights[cycle] = f;
  endtask

  function automatic void queue_write(int unsigned channel, int unsigned state,
                                      logic [ZqParamW-1:0] data);
    fw_op_t op;
    op.write = 1'b1;
    op.channel = channel;
    op.state = state;
    op.data = data;
    fw_ops.push_back(op);
  endfunction

  function automatic void queue_read(int unsigned channel, int unsigned state);
    fw_op_t op;
    op.write = 1'b0;
    op.channel = channel;
    op.state = state;
    op.data = '0;
    fw_ops.push_back(op);
  endfunction

  function automatic logic [ZqParamW-1:0] random_entry();
    logic [ZqParamW-1:0] entry = {$urandom, $urandom, $urandom, $urandom};
    // small exponents keep y inside s28 more often
    if (1'($urandom)) entry[84:80] = 5'(12 + $urandom_range(19));
    return entry;
  endfunction

  // Switch the active bank; a record of this cycle may still read the new shadow bank.
  task automatic swap(int unsigned load);
    drive_cycle(load, 2'b11);
    active_bank = !active_bank;
    walked[active_bank] = 0;
  endtask

  // A batch for the shadow bank, loaded while the datapath reads the active one. The new bank
  // is then read as in a pending swap, with the old one, and made active.
  logic [ZqParamW-1:0] batch_word[Channels][ZqStates];
  bit batch_write[Channels][ZqStates];
  source_e batch_source[Channels];
  int batch_case[Channels];

  task automatic run_batch(int unsigned load);
    logic [1:0] active_only;
    int unsigned loaded = 0;
    for (int unsigned c = 0; c < Channels; c++) begin
      for (int unsigned s = 0; s < ZqStates; s++) begin
        if (batch_write[c][s]) queue_write(c, s, batch_word[c][s]);
      end
      if (batch_source[c] != SrcNone) loaded++;
    end
    for (int unsigned n = 0; n < 32; n++) begin
      queue_read($urandom_range(loaded - 1), n % ZqStates);
    end

    // every channel of the active bank is read at least once before the swap
    active_only = active_bank ? 2'b10 : 2'b01;
    while (fw_ops.size() != 0) drive_cycle(load, active_only);
    while (walked[active_bank] < Channels) drive_cycle(100, active_only);

    for (int unsigned c = 0; c < Channels; c++) begin
      bank_source[!active_bank][c] = batch_source[c];
      bank_case[!active_bank][c]   = batch_case[c];
    end
    repeat (PendingCycles) drive_cycle(100, 2'b11);
    swap(100);
  endtask

  // Firmware reads and writes of the shadow bank mixed with idle cycles, while the datapath
  // reads the active bank. A written channel is marked random, since its words no longer
  // come from the generator.
  task automatic firmware_mix(int unsigned cycles);
    logic [1:0] active_only;
    active_only = active_bank ? 2'b10 : 2'b01;
    for (int unsigned n = 0; n < cycles; n++) begin
      int unsigned channel = $urandom_range(Channels - 1);
      int unsigned state = $urandom_range(ZqStates - 1);
      unique case ($urandom_range(
          3
      ))
        0: queue_read(channel, state);
        1: begin
          queue_write(channel, state, random_entry());
          if (bank_source[!active_bank][channel] != SrcNone) begin
            bank_source[!active_bank][channel] = SrcRandom;
          end
        end
        default: ;
      endcase
      drive_cycle(70, active_only);
    end
  endtask

  // FIRMWARE READS ACROSS RESETS
  int unsigned fw_resets_held = 0, fw_hold_checks = 0;
  int unsigned phase_reads[Banks];

  // Reset in mid-traffic. The lane drops its records, and the banks count as unknown from here
  // on, as they do after a reset of the block, so only words written since are read back.
  task automatic reset_unit(int unsigned cycles);
    @(negedge clk_i);
    if (fw_ops.size() != 0 || fw_expect.size() != 0) fail("reset with a firmware read in flight");
    rst_ni = 1'b0;
    rec_valid = 1'b0;
    fw_req = 1'b0;
    fw_resets_held += fw_held_valid;
    flights.delete();
    sent_history = '0;
    last_res_valid = 1'b0;
    active_bank = 1'b0;
    foreach (bank_source[b, c]) begin
      bank_source[b][c] = SrcNone;
      bank_case[b][c]   = -1;
      for (int s = 0; s < ZqStates; s++) begin
        bank_word[b][c][s] = 'x;
        bank_written[b][c][s] = 1'b0;
      end
    end
    walk   = '{0, 0};
    walked = '{0, 0};
    repeat (cycles) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // One to three firmware reads of shadow words with known contents.
  function automatic void queue_known_reads();
    int unsigned known[$];
    int unsigned pick;
    logic shadow = !active_bank;
    for (int unsigned c = 0; c < Channels; c++) begin
      for (int unsigned s = 0; s < ZqStates; s++) begin
        if (bank_written[shadow][c][s]) known.push_back(c * ZqStates + s);
      end
    end
    if (known.size() == 0) return;
    repeat ($urandom_range(
        1, 3
    )) begin
      pick = known[$urandom_range(known.size()-1)];
      queue_read(pick / ZqStates, pick % ZqStates);
      phase_reads[shadow]++;
    end
  endfunction

  // Shadow writes and reads, datapath traffic on the active bank and idle stretches, in random
  // order.
  task automatic shadow_traffic(int unsigned steps);
    logic [1:0] active_only = active_bank ? 2'b10 : 2'b01;
    for (int unsigned n = 0; n < steps; n++) begin
      int unsigned channel = $urandom_range(Channels - 1);
      unique case ($urandom_range(
          3
      ))
        0: begin
          for (int unsigned s = 0; s < ZqStates; s++) queue_write(channel, s, random_entry());
          bank_source[!active_bank][channel] = SrcRandom;
          bank_case[!active_bank][channel]   = -1;
        end
        1: queue_known_reads();
        2: repeat ($urandom_range(1, 12)) drive_cycle(0, active_only);
        default: repeat ($urandom_range(1, 12)) drive_cycle(100, active_only);
      endcase
      while (fw_ops.size() != 0) drive_cycle(60, active_only);
    end
  endtask

  task automatic pending_swap();
    repeat ($urandom_range(20, 100)) drive_cycle(100, 2'b11);
    swap(100);
  endtask

  // Each pass reads both banks and ends with one to three resets before the next read. The gap
  // from the last read to the reset is sometimes the shortest that lets its data out first.
  task automatic reset_phase(int unsigned passes);
    logic [1:0] active_only;
    foreach (phase_reads[b]) phase_reads[b] = 0;
    for (int unsigned n = 0; n < passes; n++) begin
      shadow_traffic(24);
      pending_swap();
      shadow_traffic(24);
      if (n % 2 == 1) begin
        pending_swap();
        shadow_traffic(8);
      end
      queue_known_reads();

      repeat (1 + n % 3) begin
        active_only = active_bank ? 2'b10 : 2'b01;
        while (fw_ops.size() != 0) drive_cycle(100, active_only);
        if (n % 4 == 0) begin
          repeat (ParamLatency) drive_cycle(100, active_only);
        end else begin
          if ($urandom_range(1)) repeat ($urandom_range(1, 20)) drive_cycle(0, active_only);
          repeat ($urandom_range(ParamLatency, 40)) drive_cycle(100, active_only);
        end
        reset_unit($urandom_range(1, 6));
        repeat ($urandom_range(1, 20)) drive_cycle(100 * $urandom_range(1), 2'b01);
      end
    end
  endtask

  // MAIN SEQUENCE
  int unsigned next_case = 0;
  int unsigned model_batches;
  int unsigned words[12];
  logic [1:0] active_only;

  initial begin
    if (!$value$plusargs("model_batches=%d", model_batches)) model_batches = 16;
    load_cases(cases);
    foreach (bank_source[b, c]) begin
      bank_source[b][c] = SrcNone;
      bank_case[b][c]   = -1;
      for (int s = 0; s < ZqStates; s++) begin
        bank_word[b][c][s] = 'x;
        bank_written[b][c][s] = 1'b0;
      end
    end
    foreach (kind_count[k]) kind_count[k] = 0;
    foreach (case_seen[n]) case_seen[n] = 1'b0;
    walk   = '{0, 0};
    walked = '{0, 0};

    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);

    // The firmware port reaches the shadow bank only: fill bank 1, swap, fill bank 0 while the
    // datapath reads bank 1, then read both banks through the datapath.
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        for (int unsigned s = 0; s < ZqStates; s++) begin
          batch_word[c][s]  = {32'(b == 0), 32'(c), 32'(s), $urandom};
          batch_write[c][s] = 1'b1;
        end
        batch_source[c] = SrcPattern;
        batch_case[c]   = -1;
      end
      run_batch(b == 0 ? 0 : 100);
    end

    // Cases with expected values of their own, 256 a batch, some batches at 60% load. Now and
    // then state 2 of a two-state set is left unwritten, as firmware may.
    while (next_case < NumCases) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        automatic bit used = (next_case + c < NumCases);
        automatic lane_case_t k = used ? cases[next_case+c] : '0;
        batch_word[c]   = '{k.s0, k.s1, k.s2};
        batch_write[c]  = '{used, used, used && (k.s0[85] || $urandom_range(3) != 0)};
        batch_source[c] = used ? SrcCase : SrcNone;
        batch_case[c]   = used ? int'(next_case + c) : -1;
      end
      run_batch((next_case / Channels) % 3 == 1 ? 60 : 100);
      next_case += Channels;
    end

    // Random parameter sets: fitted mixtures of two and three states with condition numbers up
    // to 100, and random words.
    for (int unsigned n = 0; n < model_batches; n++) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        if ($urandom_range(9) < 6) begin
          if (zqm_gen_channel(
                  {$urandom, $urandom},
                  c,
                  2 + $urandom_range(
                      1
                  ),
                  1.0 + 99.0 * $urandom_range(
                      1000
                  ) / 1000.0,
                  words
              ) != 0) begin
            fail("reference model refused a channel");
          end
          for (int s = 0; s < ZqStates; s++) begin
            batch_word[c][s] = {words[4*s+3], words[4*s+2], words[4*s+1], words[4*s]};
          end
          batch_source[c] = SrcMixture;
        end else begin
          batch_word[c]   = '{random_entry(), random_entry(), random_entry()};
          batch_source[c] = SrcRandom;
        end
        batch_write[c] = '{1'b1, 1'b1, 1'b1};
        batch_case[c]  = -1;
      end
      run_batch(n % 2 == 1 ? 70 : 100);
    end

    // Firmware read data must hold across firmware writes, and across datapath reads of the
    // bank it came from once that bank is read as in a pending swap and made active.
    firmware_mix(400);
    repeat (PendingCycles) drive_cycle(100, 2'b11);
    swap(100);

    // every channel of the last batch, then drain
    active_only = active_bank ? 2'b10 : 2'b01;
    while (walked[active_bank] < Channels) drive_cycle(100, active_only);
    repeat (Latency + 4) drive_cycle(0, 2'b00);

    reset_phase(12);
    repeat (Latency + 4) drive_cycle(0, 2'b00);

    report();
    $finish;
  end

  function automatic void report();
    int unsigned missing = 0;
    $display("lane: %0d results, %0d unclassified", results, unclassified);
    $display("lane: %0d checked against the model, %0d against the vectors", model_checks,
             case_checks);
    $display("lane: %0d parameter reads and %0d firmware reads checked", param_checks, fw_reads);
    $display("lane: firmware read data held %0d cycles, %0d over writes, %0d over datapath reads",
             fw_holds, fw_holds_over_writes, fw_holds_over_reads);
    if (fw_holds_over_writes == 0 || fw_holds_over_reads == 0) begin
      fail("firmware read data never held over a write or a datapath read of its bank");
    end
    $display("lane: firmware read data held over %0d resets, %0d hold checks", fw_resets_held,
             fw_hold_checks);
    $display("lane: %0d and %0d firmware reads of banks 0 and 1 beside the resets", phase_reads[0],
             phase_reads[1]);
    if (fw_resets_held == 0 || fw_hold_checks == 0 || phase_reads[0] == 0 || phase_reads[1] == 0)
    begin
      fail("firmware read data never held over a reset, or a bank never read beside one");
    end
    $display("lane: LLR +127 %0d, -127 %0d, 0 %0d, leak %0d, three states %0d", llr_max, llr_min,
             llr_zero, leaks, three_states);
    for (int k = 0; k < NumKinds; k++) begin
      $display("lane: kind %s %0d", KindName[k], kind_count[k]);
      if (kind_count[k] == 0) missing++;
    end
    if (missing != 0) fail($sformatf("%0d case kinds never checked", missing));
    missing = 0;
    foreach (case_seen[n]) begin
      if (!case_seen[n]) begin
        missing++;
        $display("lane: case %0d (%s) never checked", n, KindName[int'(cases[n].kind)]);
      end
    end
    if (missing != 0) fail($sformatf("%0d cases never checked", missing));
    if (llr_max == 0 || llr_min == 0 || llr_zero == 0 || leaks == 0) fail("an LLR corner missed");
    if (accuracy_checks == 0) fail("no accuracy check");
    if (zqm_accuracy_summary() != 0) fail("LLR outside the error budget");
    if (flights.size() != 0) fail($sformatf("%0d records never left", flights.size()));
    if (errors == 0) $display("tb_zq_lane: PASS");
    else $display("tb_zq_lane: FAIL, %0d errors", errors);
  endfunction

  // FIRMWARE READ DATA HOLD
  // Read data moves only at the edge that ends the cycle after a firmware read. Any other move,
  // a reset included, is a fault once the first read data is out.
  logic [1:0] fw_read_age = '0;  // firmware reads one and two edges back
  logic fw_read_out = 1'b0;

  always @(posedge clk_i) begin
    fw_read_age <= {fw_read_age[0], rst_ni && fw_req && !fw_we};
    if (fw_read_age[0]) fw_read_out <= 1'b1;
    if (fw_read_out && !fw_read_age[1]) fw_hold_checks++;
  end

  a_fw_rdata_held :
  assert property (@(posedge clk_i) fw_read_out && !fw_read_age[1] |-> fw_rdata === $past(fw_rdata))
  else
    fail($sformatf("fw_rdata_o moved to %h without a firmware read (reset %b)", fw_rdata, rst_ni));

endmodule
