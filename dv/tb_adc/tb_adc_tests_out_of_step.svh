  // FEEDLINES OUT OF STEP: CLEARS AMONG STRAY LEAD ENTRIES
  // The test feedline sends windows of rounds 40 behind the window base, so
  // every lead entry is LATE, and OUT_OF_STEP is cleared while they keep
  // coming. The model holds every read to the specification's timing. The
  // test's own checks take only outcomes that every order the specification
  // allows gives. A stray lead entry granted within 8 cycles of a clear's
  // acceptance counts before the clear or after it, and when it is the 16th
  // its set may win over the clear, so after such a clear the bit shows at
  // once, or after 16 more stray lead entries, or after 15.
  int unsigned clear_write_lead = 0;  // cycles from a write's start to its acceptance, no delays
  int clear_outcomes[3];  // set won, 16th counted before the clear, after it

  // A zero-gap window of the lead tone on feedline f; its planned acceptance.
  task automatic stray_window(input int f, input int round, output longint unsigned at);
    longint unsigned s;
    place(f, plan_end[f], 1, round, 1'b0, 0, s);
    at = plan_last[f];
  endtask

  // A W1C write of bit f, its acceptance aimed at the target cycle once the
  // write's own lead is known.
  task automatic clear_aimed(input int f, input longint unsigned target,
                             output longint unsigned accepted);
    int saved;
    longint unsigned start;
    saved = u_axil.max_delay;
    u_axil.max_delay = 0;
    if (target > clear_write_lead) wait_until(target - clear_write_lead);
    start = cycle;
    out_of_step_clear(1 << f);
    accepted = u_axil.accept_cycle;
    if (clear_write_lead == 0) clear_write_lead = int'(accepted - start);
    u_axil.max_delay = saved;
  endtask

  // A stray window on feedline f, then a read 20 cycles after the grant of
  // its lead entry, which is the only entry queued.
  task automatic stray_and_read(input int f, input int late, output logic [31:0] value);
    longint unsigned at;
    stray_window(f, late, at);
    wait_until(at + 22);
    out_of_step_read(value);
    if ((value & ~(32'h1 << f)) != 0)
      env_fail($sformatf("test: OUT_OF_STEP 0x%08h names a feedline in step", value));
  endtask

  // From reset without a restart: 15 stray lead entries leave the bit clear
  // and the 16th sets it.
  task automatic strays_from_reset(input int f, input int late);
    logic [31:0] value;
    for (int n = 1; n <= OutOfStepLeads; n++) begin
      stray_and_read(f, late, value);
      expect_equal($sformatf("from reset: OUT_OF_STEP after %0d stray lead entries", n),
                   longint'(value), n < OutOfStepLeads ? 0 : longint'(1 << f));
    end
  endtask

  // A clear in the middle of a gap, 15 stray lead entries, then the 16th with
  // a clear aimed offset cycles from its grant. The strays that follow show
  // where it counted.
  task automatic clear_trial(input int f, input int offset, input int late);
    longint unsigned at, grant, accepted, seen_at;
    logic [31:0] value;
    int shown;
    bit first;
    clear_aimed(f, cycle + 1, accepted);
    for (int n = 1; n < OutOfStepLeads; n++) begin
      stray_and_read(f, late, value);
      expect_equal($sformatf("offset %0d: OUT_OF_STEP after %0d stray lead entries", offset, n),
                   longint'(value), 0);
    end

    stray_window(f, late, at);
    grant = at + 2;
    clear_aimed(f, longint'(grant) + offset, accepted);
    seen_at = (u_axil.response_cycle > grant ? u_axil.response_cycle : grant) + 20;
    wait_until(seen_at);
    out_of_step_read(value);
    first = value[f];
    shown = first ? 0 : -1;
    for (int n = 1; n <= OutOfStepLeads; n++) begin
      stray_and_read(f, late, value);
      if (first && !value[f])
        env_fail($sformatf("test: offset %0d: OUT_OF_STEP bit cleared by a stray lead entry",
                           offset));
      if (shown < 0 && value[f]) shown = n;
    end

    // the set won, or the 16th counted before the clear, or after it
    offset = int'(longint'(accepted) - longint'(grant));
    if (shown == 0) clear_outcomes[0]++;
    else if (shown == OutOfStepLeads) clear_outcomes[1]++;
    else if (shown == OutOfStepLeads - 1) clear_outcomes[2]++;
    else
      env_fail($sformatf("test: acceptance %0d cycles from the 16th grant: bit shown after %0d more stray lead entries",
                         offset, shown));
    if (offset < -8 && shown != OutOfStepLeads - 1)
      env_fail($sformatf("test: acceptance %0d cycles from the 16th grant: bit shown after %0d more stray lead entries, 15 expected",
                         offset, shown));
    if (offset > 8 && shown != OutOfStepLeads)
      env_fail($sformatf("test: acceptance %0d cycles from the 16th grant: bit shown after %0d more stray lead entries, 16 expected",
                         offset, shown));
  endtask

  // Stray lead entries in every cycle: a held trigger of the lead tone, its
  // window trigger followed by OVERRUN triggers, cleared every 20 to 40
  // cycles. After the last clear, 16 stray lead entries granted more than 8
  // cycles after its acceptance must set the bit.
  task automatic clears_in_flood(input int f, input int late);
    logic [31:0] value;
    longint unsigned last_accept;
    int later;
    env_flood(f, 1200, $urandom_range(3, 0), 1, late, 1'b0, 0);
    wait_cycles(40);
    repeat (12) begin
      wait_cycles($urandom_range(40, 17));
      out_of_step_clear(1 << f);
      last_accept = u_axil.accept_cycle;
      out_of_step_read(value);
    end
    env_wait_accepted(f);
    wait_cycles(100);
    out_of_step_read(value);
    later = 0;
    foreach (env_trig_log[k])
      if (env_trig_log[k].f == f && env_trig_log[k].cycle + 2 > last_accept + 8) later++;
    expect_at_least("stray triggers accepted after the last clear in the flood", later,
                    OutOfStepLeads);
    expect_equal("OUT_OF_STEP after the flood", longint'(value), longint'(1 << f));
  endtask

  // The others send rounds in step, the test feedline 40 rounds behind with
  // every tone, and clears fall at random points between them.
  task automatic clears_among_rounds(input int f, input int round);
    logic [31:0] value;
    for (int k = 0; k < 60; k++) begin
      for (int g = 0; g < Feedlines; g++)
        window_after(g, $urandom_range(12, 0), tone_mask(g, 1'b0),
                     (g == f) ? round - 40 : round, 1'b0, $urandom_range(3, 0));
      round++;
      pace();
      if (k < 40 && $urandom_range(2, 0) == 0) begin
        wait_cycles($urandom_range(60, 0));
        out_of_step_clear(1 << f);
      end
      out_of_step_read(value);
      if ((value & ~(32'h1 << f)) != 0)
        env_fail($sformatf("test: OUT_OF_STEP 0x%08h names a feedline in step", value));
    end
    env_wait_accepted(-1);
    wait_cycles(200);
    out_of_step_read(value);
    expect_equal("OUT_OF_STEP after 20 rounds without a clear", longint'(value),
                 longint'(1 << f));
  endtask

  task automatic test_adc_stray_clear();
    zq_adc_setup_t setup;
    int f, late;
    setup = env_default_setup();
    all_checks(setup);
    for (int g = 0; g < Feedlines; g++) set_window(setup, g, 4, 60, $urandom_range(31, 0));
    setup.timeout = 600;
    env_reset(8);
    cur = setup;
    plan_reset();
    env_configure(setup, 0);
    env_set_tready(SinkAlways);
    f = $urandom_range(Feedlines - 1, 0);
    late = int'(cur.round_start) - 40;
    strays_from_reset(f, late);

    // every offset of the clear from the 16th grant, from 12 before to 12 after
    foreach (clear_outcomes[k]) clear_outcomes[k] = 0;
    for (int offset = -12; offset <= 12; offset++) clear_trial(f, offset, late);
    $display("clears at the 16th stray lead entry: the set won %0d times, the entry counted before the clear %0d and after it %0d",
             clear_outcomes[0], clear_outcomes[1], clear_outcomes[2]);

    clears_in_flood(f, late);
    env_wait_accepted(-1);
    wait_cycles(100);
    clears_among_rounds(f, int'(cur.round_start));
    drain_all();
  endtask
