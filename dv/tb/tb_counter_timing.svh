  // COUNTER TIMING
  // interface.rst, Counter clear and Counter timing: a clear whose CTRL write is
  // accepted in cycle A clears every counter in A + 5, and a read accepted in
  // cycle R counts exactly the events with A + 5 <= e + D <= R, e the cycle the
  // event shows at a port and D the counter's delay. The model keeps the event
  // cycles (zqm_counter_events); the testbench keeps A and the refusals, which
  // the model does not follow. Reads are checked once the model knows every
  // event up to them: at a quiet point or at the end of the run.
  typedef struct {
    int index;
    longint unsigned read_at;
    logic [31:0] value;
    longint clear_at;
    longint unsigned refused_lo;
    longint unsigned refused_hi;
  } counter_read_t;

  longint clear_at = -1;  // acceptance of the last clear, -1 for none since reset
  longint unsigned refused_min_at_clear = 0;
  longint unsigned refused_max_at_clear = 0;
  counter_read_t counter_reads[$];
  int unsigned counter_reads_checked = 0;

  function automatic void reset_counter_timing();
    clear_at = -1;
    refused_min_at_clear = 0;
    refused_max_at_clear = 0;
    counter_reads.delete();
  endfunction

  // A clear accepted: address and data share a cycle.
  function automatic void note_clear();
    if (u_axil.aw_accept_cycle != u_axil.w_accept_cycle)
      fail($sformatf("clear: address accepted in cycle %0d, data in %0d", u_axil.aw_accept_cycle,
                     u_axil.w_accept_cycle));
    clear_at = longint'(u_axil.accept_cycle);
    refused_min_at_clear = refused_min;
    refused_max_at_clear = refused_max;
  endfunction

  // One counter read, kept with its acceptance cycle for a later check.
  task automatic read_counter_timed(input int index, output logic [31:0] value);
    reg_read(ZqRegCounterBase + 16'(4 * index), value);
    counter_reads.push_back('{index: index, read_at: u_axil.read_accept_cycle, value: value,
                              clear_at: clear_at,
                              refused_lo: refused_min - refused_min_at_clear,
                              refused_hi: refused_max - refused_max_at_clear});
  endtask

  // Events of a counter that a read accepted in cycle read_at after the clear
  // at clear_at counts, surely (lo) and possibly (hi).
  function automatic void counter_window(input int index, input longint unsigned read_at,
                                         input longint clear_at, output longint lo,
                                         output longint hi);
    lo = zqm_counter_events(index, (clear_at < 0) ? 0 : longint'(clear_at) + 5, read_at, hi);
  endfunction

  function automatic void check_counter_reads();
    longint lo, hi;
    foreach (counter_reads[k]) begin
      if (counter_reads[k].index == ZqCntRefused) begin
        lo = longint'(counter_reads[k].refused_lo);
        hi = longint'(counter_reads[k].refused_hi);
      end else begin
        counter_window(counter_reads[k].index, counter_reads[k].read_at,
                       counter_reads[k].clear_at, lo, hi);
      end
      if (longint'(counter_reads[k].value) < lo || longint'(counter_reads[k].value) > hi)
        fail($sformatf("counter %s read in cycle %0d is %0d, the events from the clear in cycle %0d give %0d to %0d",
                       counter_name(counter_reads[k].index), counter_reads[k].read_at,
                       counter_reads[k].value, counter_reads[k].clear_at, lo, hi));
      counter_reads_checked++;
    end
    counter_reads.delete();
  endfunction
