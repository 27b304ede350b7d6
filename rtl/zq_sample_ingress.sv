// Sample ingress of one feedline: sample words, trigger queue and the window control of every word.
module zq_sample_ingress
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgAdc
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            enable_i,
    input  zq_adc_word_t                    adc_i,
    input  logic                            trig_valid_i,
    input  zq_trigger_t                     trig_i,
    input  logic                            trig_bank_i,
    input  logic                            trig_out_of_range_i,
    input  logic                            trig_swap_late_i,
    output logic                            trig_ready_o,
    input  logic           [  ZqDecimW-1:0] decim_i,
    input  logic           [ZqBoxcarsW-1:0] boxcars_i,
    input  logic           [  ZqAlignW-1:0] align_i,
    output zq_adc_word_t                    word_o,
    output zq_word_ctrl_t                   ctrl_o,
    output logic                            entry_valid_o,
    output zq_trig_entry_t                  entry_o,
    input  logic                            entry_ready_i,
    output logic                            window_busy_o,        // up to the last close on ctrl_o
    output logic           [           1:0] window_bank_busy_o    // the same, by bank
);

  localparam int unsigned OffsetW = ZqAlignW + 1;  // lane + ALIGN, 0 to 34
  localparam int unsigned WaitW = 3;  // whole words from the trigger to the start, less one
  localparam int unsigned RemW = ZqDecimW + 1;  // last sample of the boxcar from lane 0
  localparam int unsigned WindowW = ZqDecimW + ZqBoxcarsW;
  localparam int unsigned EndW = WindowW + 1;
  localparam int unsigned CountLoW = 16;
  localparam int unsigned CountHiW = ZqTimeW - 2 - CountLoW;
  localparam int unsigned StampLoW = CountLoW + 2;
  localparam int unsigned NearW = OffsetW + 1;  // lane + ALIGN + 4, and end_dist_q below 64

  if (ZqSampleIngressLatency != 2) begin : g_bad_latency
    $error("zq_sample_ingress: built for ZqSampleIngressLatency = 2");
  end

  // WORD COUNT
  // The high part takes its incremented copy when the low part wraps. The copy is built in two
  // halves over two cycles and is stale for two cycles after a wrap, where a timestamp never
  // carries into the high part. Within 8 words of a wrap, wrap_gap_q holds 2^16 less the low
  // part, so the carry of a timestamp is known from lane + ALIGN without the low sum.
  localparam int unsigned HalfW = CountHiW / 2;

  logic [CountLoW-1:0] count_lo_q;
  logic [CountHiW-1:0] count_hi_q;
  logic [HalfW:0] count_half_inc_q;
  logic [CountHiW-1:0] count_hi_inc_q;
  logic wrap_near_q;
  logic [3:0] wrap_gap_q;
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_lo_q <= '0;
      count_hi_q <= '0;
      count_half_inc_q <= (HalfW + 1)'(1);
      count_hi_inc_q <= CountHiW'(1);
      wrap_near_q <= 1'b0;
      wrap_gap_q <= '0;
      started_q <= 1'b0;
    end else begin
      count_lo_q <= count_lo_q + CountLoW'(1);
      count_half_inc_q <= {1'b0, count_hi_q[HalfW-1:0]} + (HalfW + 1)'(1);
      count_hi_inc_q <= {
        count_hi_q[CountHiW-1:HalfW] + (CountHiW - HalfW)'(count_half_inc_q[HalfW]),
        count_half_inc_q[HalfW-1:0]
      };
      if (&count_lo_q) begin
        count_hi_q <= count_hi_inc_q;
      end
      wrap_near_q <= (&count_lo_q[CountLoW-1:4]) && (count_lo_q[3:0] >= 4'd7) &&
          (count_lo_q[3:0] != 4'd15);
      wrap_gap_q <= ~count_lo_q[3:0];
      started_q <= 1'b1;
    end
  end

  // STATIC SETTINGS
  // The window length W is ready two cycles after the settings, the other values one cycle after.
  // The rows of D B are reduced to a sum and a carry row in the first cycle, with no carry chain,
  // because the settings arrive late at the feedline's ports. The second cycle adds the two rows.
  typedef struct packed {
    logic [WindowW-1:0] sum;
    logic [WindowW-1:0] carry;
  } window_rows_t;

  function automatic window_rows_t window_rows(logic [ZqDecimW-1:0] decim,
                                               logic [ZqBoxcarsW-1:0] boxcars);
    window_rows_t rows;
    logic [WindowW-1:0] row, sum, carry;
    rows = '0;
    for (int j = 0; j < ZqDecimW; j++) begin
      row = decim[j] ? WindowW'(boxcars) << j : '0;
      sum = rows.sum ^ rows.carry ^ row;
      carry = ((rows.sum & rows.carry) | (rows.sum & row) | (rows.carry & row)) << 1;
      rows.sum = sum;
      rows.carry = carry;
    end
    return rows;
  endfunction

  window_rows_t window_rows_q;
  logic [ZqDecimW-1:0] decim_m1_q;
  logic [ZqDecimW-1:0] decim_m4_q;
  logic [ZqBoxcarsW-1:0] boxcars_m1_q;
  logic [WindowW-1:0] window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_rows_q <= '0;
      decim_m1_q <= '0;
      decim_m4_q <= '0;
      boxcars_m1_q <= '0;
      window_q <= '0;
    end else begin
      window_rows_q <= window_rows(decim_i, boxcars_i);
      decim_m1_q <= decim_i - ZqDecimW'(1);
      decim_m4_q <= decim_i - ZqDecimW'(4);
      boxcars_m1_q <= boxcars_i - ZqBoxcarsW'(1);
      window_q <= window_rows_q.sum + window_rows_q.carry;
    end
  end

  // TRIGGER ACCEPTANCE
  logic queue_ready;
  logic accept;
  logic overrun;
  logic no_window;
  logic [OffsetW-1:0] offset;
  logic [StampLoW-1:0] stamp_lo;
  logic stamp_carry;
  zq_trig_entry_t entry_in;

  logic staged_window_q;
  logic [OffsetW-1:0] staged_offset_q;
  logic staged_bank_q;
  logic delayed_window_q;
  logic [OffsetW-1:0] delayed_offset_q;
  logic [EndW-1:0] end_dist_q;
  logic end_far_q;

  assign trig_ready_o = started_q && enable_i && queue_ready;
  assign accept = trig_valid_i && trig_ready_o;
  assign offset = OffsetW'(trig_i.lane) + OffsetW'(align_i);

  // A window accepted in either of the two previous cycles overruns every trigger of this one, as
  // it lasts far longer than ALIGN, so its end can enter end_dist_q two cycles late, once W is
  // ready. end_far_q marks an end_dist_q beyond any lane + ALIGN and keeps the compare six bits
  // wide.
  assign overrun = staged_window_q || delayed_window_q || end_far_q ||
      ((NearW'(offset) + NearW'(4)) < NearW'(end_dist_q[NearW-2:0]));

  // A swap-late trigger is OVERRUN for its window, so it opens none and leaves E as it was.
  assign no_window = overrun || trig_swap_late_i;

  assign stamp_lo = {count_lo_q, 2'b00} + StampLoW'(offset);
  assign stamp_carry = wrap_near_q && (offset >= {wrap_gap_q, 2'b00});

  always_comb begin
    entry_in.trig = trig_i;
    entry_in.timestamp = {stamp_carry ? count_hi_inc_q : count_hi_q, stamp_lo};
    entry_in.overrun = no_window;
    entry_in.bank = trig_bank_i;
    entry_in.swap_late = trig_swap_late_i;
    entry_in.out_of_range = trig_out_of_range_i;
  end

  // TRIGGER QUEUE
  localparam int unsigned QueueCountW = $clog2(ZqTrigQueueDepth + 1);
  logic [QueueCountW-1:0] queue_count;

  zq_fifo #(
      .T    (zq_trig_entry_t),
      .Depth(ZqTrigQueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (accept),
      .in_ready_o (queue_ready),
      .in_data_i  (entry_in),
      .out_valid_o(entry_valid_o),
      .out_ready_i(entry_ready_i),
      .out_data_o (entry_o),
      .count_o    (queue_count)
  );

  // STAGED WINDOW AND END OF THE LATEST WINDOW
  // end_dist_q is E less the first sample of the current word, floored at 0, leaving out the
  // windows of the two previous triggers.
  logic [EndW-1:0] end_dist_d;

  always_comb begin
    if (delayed_window_q) begin
      end_dist_d = EndW'(delayed_offset_q) + EndW'(window_q) - EndW'(8);
    end else if (end_dist_q > EndW'(4)) begin
      end_dist_d = end_dist_q - EndW'(4);
    end else begin
      end_dist_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_window_q <= 1'b0;
      staged_offset_q <= '0;
      staged_bank_q <= 1'b0;
      delayed_window_q <= 1'b0;
      delayed_offset_q <= '0;
      end_dist_q <= '0;
      end_far_q <= 1'b0;
    end else begin
      staged_window_q <= accept && !no_window;
      if (accept) begin
        staged_offset_q <= offset;
        staged_bank_q   <= trig_bank_i;
      end
      delayed_window_q <= staged_window_q;
      delayed_offset_q <= staged_offset_q;
      end_dist_q <= end_dist_d;
      end_far_q <= end_dist_d >= EndW'(2 ** (NearW - 1));
    end
  end

  // WAITING WINDOW
  logic staged_now;
  logic staged_later;
  logic pend_q;
  logic [WaitW-1:0] pend_wait_q;
  logic [1:0] pend_lane_q;
  logic pend_bank_q;
  logic pend_now;

  logic start;
  logic [1:0] start_lane;
  logic start_bank;

  assign staged_now = staged_window_q && (staged_offset_q[OffsetW-1:2] == '0);
  assign staged_later = staged_window_q && (staged_offset_q[OffsetW-1:2] != '0);
  assign pend_now = pend_q && (pend_wait_q == '0);

  assign start = staged_now || pend_now;
  assign start_lane = staged_now ? staged_offset_q[1:0] : pend_lane_q;
  assign start_bank = staged_now ? staged_bank_q : pend_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
      pend_wait_q <= '0;
      pend_lane_q <= '0;
      pend_bank_q <= 1'b0;
    end else if (staged_later) begin
      pend_q <= 1'b1;
      pend_wait_q <= WaitW'(staged_offset_q[OffsetW-1:2] - (OffsetW - 2)'(1));
      pend_lane_q <= staged_offset_q[1:0];
      pend_bank_q <= staged_bank_q;
    end else if (pend_now) begin
      pend_q <= 1'b0;
    end else if (pend_q) begin
      pend_wait_q <= pend_wait_q - WaitW'(1);
    end
  end

  // RUNNING WINDOW
  // rem_q is the distance from lane 0 of the word to the last sample of the current boxcar.
  logic run_q;
  logic [RemW-1:0] rem_q;
  logic [ZqBoxcarsW-1:0] box_q;
  logic last_q;
  logic run_bank_q;

  logic old_close;
  logic old_end;
  logic [RemW-1:0] start_rem;
  logic new_close;
  logic first_last;

  logic [RemW-1:0] cur_rem;
  logic cur_close;
  logic [ZqBoxcarsW-1:0] cur_box;
  logic [ZqBoxcarsW-1:0] box_d;
  logic [RemW-1:0] rem_d;

  assign old_close = run_q && (rem_q[RemW-1:2] == '0);
  assign old_end = old_close && last_q;
  assign start_rem = RemW'(start_lane) + RemW'(decim_m1_q);
  assign new_close = start && (start_rem[RemW-1:2] == '0);
  assign first_last = (boxcars_m1_q == '0);

  assign cur_rem = start ? start_rem : rem_q;
  assign cur_close = start ? new_close : old_close;
  assign cur_box = start ? '0 : box_q;
  assign box_d = cur_box + ZqBoxcarsW'(cur_close);
  assign rem_d = cur_close ? cur_rem + RemW'(decim_m4_q) : cur_rem - RemW'(4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      rem_q <= '0;
      box_q <= '0;
      last_q <= 1'b0;
      run_bank_q <= 1'b0;
    end else begin
      run_q <= start || (run_q && !old_end);
      if (start || run_q) begin
        rem_q  <= rem_d;
        box_q  <= box_d;
        last_q <= (box_d == boxcars_m1_q);
      end
      if (start) begin
        run_bank_q <= start_bank;
      end
    end
  end

  // WORD CONTROL
  zq_word_ctrl_t ctrl_d;

  always_comb begin
    ctrl_d = '0;
    for (int unsigned lane = 0; lane < ZqWordLanes; lane++) begin
      ctrl_d.lane_valid[lane] = (run_q && (!old_end || (lane <= 32'(rem_q[1:0])))) ||
          (start && (lane >= 32'(start_lane)));
    end
    ctrl_d.start = start;
    ctrl_d.start_lane = start ? start_lane : 2'd0;
    ctrl_d.close = old_close || new_close;
    ctrl_d.bank = start_bank;
    if (old_close) begin
      ctrl_d.close_lane = rem_q[1:0];
      ctrl_d.boxcar = box_q;
      ctrl_d.last = last_q;
      ctrl_d.bank = run_bank_q;
    end else if (new_close) begin
      ctrl_d.close_lane = start_rem[1:0];
      ctrl_d.last = first_last;
    end else if (!start) begin
      ctrl_d.bank = run_bank_q;
    end
  end

  // OUTPUT REGISTERS
  zq_adc_word_t word_q;

  always_ff @(posedge clk_i) begin
    word_q <= adc_i;
    word_o <= word_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_o <= '0;
    end else begin
      ctrl_o <= ctrl_d;
    end
  end

  // WINDOW STATE
  // A window counts from the cycle after its trigger until its last close has left on ctrl_o.
  logic closing;

  assign closing = ctrl_o.close && ctrl_o.last;
  assign window_busy_o = staged_window_q || pend_q || run_q || closing;

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      window_bank_busy_o[bank] = (staged_window_q && (staged_bank_q == bank[0])) ||
          (pend_q && (pend_bank_q == bank[0])) || (run_q && (run_bank_q == bank[0])) ||
          (closing && (ctrl_o.bank == bank[0]));
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.build == ZqBuildAdc)
    else $fatal(1, "zq_sample_ingress: used in a non-ADC build");
  end

  logic reset_seen;

  zq_reset_seen u_reset_seen (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seen_o(reset_seen)
  );

  // Reference sample count and the previous close, for the checks below.
  logic [ZqTimeW-1:0] check_count_q;
  logic check_prev_last_q;
  logic [ZqBoxcarsW-1:0] check_prev_box_q;
  logic [ZqWordLanes-1:0] check_below_start;
  logic [ZqWordLanes-1:0] check_to_close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_count_q <= '0;
      check_prev_last_q <= 1'b1;
      check_prev_box_q <= '0;
    end else begin
      check_count_q <= check_count_q + ZqTimeW'(4);
      if (ctrl_o.close) begin
        check_prev_last_q <= ctrl_o.last;
        check_prev_box_q  <= ctrl_o.boxcar;
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < ZqWordLanes; lane++) begin
      check_below_start[lane] = lane < 32'(ctrl_o.start_lane);
      check_to_close[lane] = ctrl_o.close && (lane <= 32'(ctrl_o.close_lane));
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_ready_in_reset :
  assert property (@(posedge clk_i) reset_seen && !rst_ni |-> !trig_ready_o)
  else $error("zq_sample_ingress: trig_ready_o high in reset");

  a_ready_cycle0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_count_q == '0 |-> !trig_ready_o)
  else $error("zq_sample_ingress: trig_ready_o high at cycle 0");

  a_queue_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> queue_ready)
  else $error("zq_sample_ingress: trigger queue pushed while full");

  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_count <= QueueCountW'(ZqTrigQueueDepth))
  else $error("zq_sample_ingress: trigger queue overflow");

  a_entry_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_o && !entry_ready_i |=> entry_valid_o && $stable(
      entry_o
  ))
  else $error("zq_sample_ingress: entry changed or dropped before it was taken");

  a_timestamp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> entry_in.timestamp == check_count_q + ZqTimeW'(offset))
  else $error("zq_sample_ingress: timestamp differs from 4c + lane + ALIGN");

  // The offered trigger is looked at only while it is valid, as an idle port may float.
  a_stamp_carry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trig_valid_i |-> stamp_carry == ((StampLoW + 1)'({count_lo_q, 2'b00}) + (StampLoW + 1)'(offset) >=
      (StampLoW + 1)'(2 ** StampLoW)))
  else $error("zq_sample_ingress: timestamp carry disagrees with the low sum");

  a_overrun_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trig_valid_i |-> overrun == (staged_window_q || delayed_window_q ||
      ((EndW'(offset) + EndW'(4)) < end_dist_q)))
  else $error("zq_sample_ingress: short OVERRUN compare disagrees with the full one");

  a_decim_setting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      staged_window_q |-> decim_m1_q >= ZqDecimW'(ZqDecimMin - 1) &&
      decim_m1_q < ZqDecimW'(ZqDecimMax))
  else $error("zq_sample_ingress: D out of range");

  a_window_setting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      delayed_window_q |-> window_q >= WindowW'(ZqWindowMin) && window_q <= WindowW'(ZqWindowMax))
  else $error("zq_sample_ingress: W out of range");

  a_start_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      staged_window_q |-> EndW'(staged_offset_q) >= end_dist_q)
  else $error("zq_sample_ingress: window starts before the previous one ends");

  a_one_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) staged_later |-> !pend_q)
  else $error("zq_sample_ingress: second window waiting to start");

  a_one_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(staged_now && pend_q))
  else $error("zq_sample_ingress: two windows start in one word");

  a_start_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start && run_q |-> old_end)
  else $error("zq_sample_ingress: window starts while another runs on");

  a_one_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(old_close && new_close))
  else $error("zq_sample_ingress: two boxcars close in one word");

  a_start_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_o.start |-> ctrl_o.lane_valid[ctrl_o.start_lane] &&
      ((ctrl_o.lane_valid & check_below_start & ~check_to_close) == '0))
  else $error("zq_sample_ingress: lane_valid disagrees with the start lane");

  a_close_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_o.close |-> ctrl_o.lane_valid[ctrl_o.close_lane])
  else $error("zq_sample_ingress: boxcar closes at a lane outside the window");

  a_boxcar_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_o.close |-> ctrl_o.boxcar == (check_prev_last_q ? '0 : check_prev_box_q + ZqBoxcarsW'(1)))
  else $error("zq_sample_ingress: boxcar index does not step by one");

  a_boxcar_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_o.close |-> ctrl_o.last == (ctrl_o.boxcar == boxcars_m1_q))
  else $error("zq_sample_ingress: last flag disagrees with B - 1");

  a_end_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_o.close && ctrl_o.last && ctrl_o.start |-> ctrl_o.start_lane > ctrl_o.close_lane)
  else $error("zq_sample_ingress: window ends before it starts");

  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(ctrl_o))
  else $error("zq_sample_ingress: unknown word control");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
