// Statistics registers and windows of the register file.
module zq_regfile_stats
  import zq_pkg::*;
#(
    parameter zq_cfg_t Cfg = ZqCfgIq
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic             [ZqAxilAddrW-1:0] addr_i,
    input  logic                               write_i,
    input  logic             [ZqAxilDataW-1:0] wdata_i,
    output logic                               hit_o,         // address is a statistics register
    output logic                               read_only_o,
    output logic                               bad_value_o,   // refusal by the written value
    output logic                               refused_o,     // refusal by the unit state
    input  logic                               req_i,         // accepted read or committed write
    input  logic                               resp_start_i,  // response is raised next cycle
    output logic                               ready_o,
    output logic             [ZqAxilDataW-1:0] rdata_o,
    output zq_stats_ctrl_t                     ctrl_o,
    input  zq_stats_status_t                   status_i,
    output zq_stat_rd_req_t                    rd_req_o,
    input  zq_stat_rd_rsp_t                    rd_rsp_i
);

  localparam int unsigned AddrW = ZqAxilAddrW;
  localparam int unsigned DataW = ZqAxilDataW;
  localparam int unsigned WordLsb = 2;
  localparam int unsigned WindowLsb = 14;  // HIST and CAPTURE take a quarter of the map each
  localparam int unsigned MomentLsb = 6;
  localparam int unsigned MomentSelW = 4;
  localparam int unsigned FieldSelW = 3;
  localparam logic [2**FieldSelW-1:0] SignedField = 8'b0010_0110;  // SUM_IQ, SUM_Q, SUM_I
  localparam int unsigned CaptureWordW = 2;
  localparam int unsigned EntryAw = $clog2(Cfg.channels * ZqStates);
  localparam logic [1:0] WindowHist = 2'b10;
  localparam logic [1:0] WindowCapture = 2'b11;

  // Register fields
  localparam int unsigned CtrlFreeze = 0;
  localparam int unsigned CtrlClearMoments = 1;
  localparam int unsigned CtrlClearHist = 2;
  localparam int unsigned CaptureArm = 0;
  localparam int unsigned CaptureFilter = 1;
  localparam int unsigned CaptureChannelLsb = 8;
  localparam int unsigned SelectStateLsb = 8;
  localparam int unsigned OffsetQLsb = 16;
  localparam int unsigned ShiftQLsb = 8;
  localparam int unsigned CaptureRunning = 16;

  typedef enum logic [3:0] {
    SelNone,
    SelCtrl,
    SelStatus,
    SelHistSelect,
    SelHistOffset,
    SelHistShift,
    SelCaptureCtrl,
    SelCaptureStatus,
    SelMomentSelect,
    SelMoment,
    SelHist,
    SelCapture
  } sel_e;

  sel_e sel;
  logic [ZqChannelW-1:0] select_channel;
  logic [ZqPrepW-1:0] select_state;

  // Registers
  logic freeze_q;
  logic clear_moments_q;
  logic clear_hist_q;
  logic [ZqChannelW-1:0] hist_channel_q;
  logic [ZqPrepW-1:0] hist_state_q;
  zq_sample_t offset_i_q;
  zq_sample_t offset_q_q;
  logic [ZqHistShiftW-1:0] shift_i_q;
  logic [ZqHistShiftW-1:0] shift_q_q;
  logic arm_q;
  logic capture_filter_q;
  logic [ZqChannelW-1:0] capture_channel_q;
  logic [ZqChannelW-1:0] moment_channel_q;
  logic [ZqPrepW-1:0] moment_state_q;
  zq_moment_entry_t snapshot_q;

  // Access
  logic apply_q;  // committed write, applied as its response is raised
  logic pending_q;
  logic [DataW-1:0] rdata_q;
  logic [DataW-1:0] plain_rdata;
  logic [DataW-1:0] capture_word;
  logic [DataW-1:0] moment_word;
  logic [ZqMomentW-1:0] snapshot_fields[2**FieldSelW];
  logic [ZqMomentW-1:0] moment_field;
  logic moment_sign;
  logic ram_access;
  logic [EntryAw-1:0] moment_entry;

  // DECODE
  assign select_channel = wdata_i[ZqChannelW-1:0];
  assign select_state   = wdata_i[SelectStateLsb+:ZqPrepW];

  always_comb begin
    sel = SelNone;
    if (addr_i[WordLsb-1:0] == '0) begin
      if (addr_i[AddrW-1:WindowLsb] == WindowHist) begin
        sel = SelHist;
      end else if (addr_i[AddrW-1:WindowLsb] == WindowCapture) begin
        sel = SelCapture;
      end else if ((addr_i[AddrW-1:MomentLsb] == ZqRegMomentBase[AddrW-1:MomentLsb]) &&
                   (32'(addr_i[WordLsb+:MomentSelW]) < ZqMomentWords)) begin
        sel = SelMoment;
      end else begin
        unique case (addr_i)
          ZqRegStatsCtrl: sel = SelCtrl;
          ZqRegStatsStatus: sel = SelStatus;
          ZqRegHistSelect: sel = SelHistSelect;
          ZqRegHistOffset: sel = SelHistOffset;
          ZqRegHistShift: sel = SelHistShift;
          ZqRegCaptureCtrl: sel = SelCaptureCtrl;
          ZqRegCaptureStatus: sel = SelCaptureStatus;
          ZqRegMomentSelect: sel = SelMomentSelect;
          default: sel = SelNone;
        endcase
      end
    end
  end

  assign hit_o = sel != SelNone;
  assign read_only_o = sel inside {SelStatus, SelCaptureStatus, SelMoment, SelHist, SelCapture};
  assign bad_value_o = write_i && (sel == SelMomentSelect) &&
      ((select_state == ZqStateAny) || (32'(select_channel) >= Cfg.channels));

  // REFUSALS BY STATE
  always_comb begin
    refused_o = 1'b0;
    if (write_i) begin
      unique case (sel)
        SelCtrl:
        refused_o = (wdata_i[CtrlClearMoments] && status_i.clearing_moments) ||
            (wdata_i[CtrlClearHist] && status_i.clearing_hist);
        SelHistSelect, SelHistOffset, SelHistShift: refused_o = !freeze_q;
        SelMomentSelect: refused_o = !freeze_q || status_i.clearing_moments;
        default: ;
      endcase
    end else begin
      unique case (sel)
        SelHist: refused_o = !freeze_q || status_i.clearing_hist;
        SelCapture: refused_o = status_i.capture_running;
        default: ;
      endcase
    end
  end

  // WRITES
  // Settings change as the write response is raised, so they apply to exactly the records that
  // reach the feedback port after the response.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q           <= 1'b0;
      freeze_q          <= 1'b0;
      clear_moments_q   <= 1'b0;
      clear_hist_q      <= 1'b0;
      hist_channel_q    <= '0;
      hist_state_q      <= '0;
      offset_i_q        <= '0;
      offset_q_q        <= '0;
      shift_i_q         <= '0;
      shift_q_q         <= '0;
      arm_q             <= 1'b0;
      capture_filter_q  <= 1'b0;
      capture_channel_q <= '0;
      moment_channel_q  <= '0;
      moment_state_q    <= '0;
    end else begin
      clear_moments_q <= 1'b0;
      clear_hist_q    <= 1'b0;
      arm_q           <= 1'b0;

      if (req_i && write_i) begin
        apply_q <= 1'b1;
        if (sel == SelMomentSelect) begin
          moment_channel_q <= select_channel;
          moment_state_q   <= select_state;
        end
      end

      if (resp_start_i && apply_q) begin
        apply_q <= 1'b0;
        unique case (sel)
          SelCtrl: begin
            freeze_q        <= wdata_i[CtrlFreeze];
            clear_moments_q <= wdata_i[CtrlClearMoments];
            clear_hist_q    <= wdata_i[CtrlClearHist];
          end
          SelHistSelect: begin
            hist_channel_q <= select_channel;
            hist_state_q   <= select_state;
          end
          SelHistOffset: begin
            offset_i_q <= wdata_i[ZqSampleW-1:0];
            offset_q_q <= wdata_i[OffsetQLsb+:ZqSampleW];
          end
          SelHistShift: begin
            shift_i_q <= wdata_i[ZqHistShiftW-1:0];
            shift_q_q <= wdata_i[ShiftQLsb+:ZqHistShiftW];
          end
          SelCaptureCtrl: begin
            arm_q             <= wdata_i[CaptureArm];
            capture_filter_q  <= wdata_i[CaptureFilter];
            capture_channel_q <= wdata_i[CaptureChannelLsb+:ZqChannelW];
          end
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    ctrl_o                 = '0;
    ctrl_o.freeze          = freeze_q;
    ctrl_o.clear_moments   = clear_moments_q;
    ctrl_o.clear_hist      = clear_hist_q;
    ctrl_o.hist_channel    = hist_channel_q;
    ctrl_o.hist_state      = hist_state_q;
    ctrl_o.offset_i        = offset_i_q;
    ctrl_o.offset_q        = offset_q_q;
    ctrl_o.shift_i         = shift_i_q;
    ctrl_o.shift_q         = shift_q_q;
    ctrl_o.capture_arm     = arm_q;
    ctrl_o.capture_filter  = capture_filter_q;
    ctrl_o.capture_channel = capture_channel_q;
  end

  // MEMORY READS
  assign moment_entry = EntryAw'({select_channel, 1'b0}) + EntryAw'(select_channel) +
      EntryAw'(select_state);

  // A histogram or capture read, and the snapshot load of a MOMENT_SELECT write, wait for the
  // statistics unit.
  assign ram_access = req_i && (write_i ? (sel == SelMomentSelect) : (sel inside {SelHist, SelCapture}));

  always_comb begin
    rd_req_o = '0;
    rd_req_o.req = ram_access;
    unique case (sel)
      SelHist: begin
        rd_req_o.target = ZqStatRdHist;
        rd_req_o.addr   = addr_i[WordLsb+:ZqHistBinW];
      end
      SelCapture: begin
        rd_req_o.target = ZqStatRdCapture;
        rd_req_o.addr   = ZqHistBinW'(addr_i[WordLsb+CaptureWordW+:ZqCaptureAddrW]);
      end
      default: begin
        rd_req_o.target = ZqStatRdMoment;
        rd_req_o.addr   = ZqHistBinW'(moment_entry);
      end
    endcase
  end

  always_comb begin
    unique case (addr_i[WordLsb+:CaptureWordW])
      2'd0: capture_word = {rd_rsp_i.capture.q, rd_rsp_i.capture.i};
      2'd1:
      capture_word = {
        rd_rsp_i.capture.erasure,
        rd_rsp_i.capture.leak,
        rd_rsp_i.capture.hard,
        rd_rsp_i.capture.status,
        rd_rsp_i.capture.prepared,
        rd_rsp_i.capture.round,
        rd_rsp_i.capture.channel
      };
      2'd2: capture_word = DataW'({rd_rsp_i.capture.bank, rd_rsp_i.capture.llr});
      default: capture_word = rd_rsp_i.capture.timestamp;
    endcase
  end

  // READ DATA OF THE PLAIN REGISTERS
  // Fields as read; entries past the six fields are zero so the read mux is 2^n wide.
  for (genvar f = 0; f < 2 ** FieldSelW; f++) begin : g_field
    if (f < ZqMomentFields) begin : g_used
      assign snapshot_fields[f] = snapshot_q[f];
    end else begin : g_none
      assign snapshot_fields[f] = '0;
    end
  end

  assign moment_field = snapshot_fields[addr_i[WordLsb+1+:FieldSelW]];
  assign moment_sign = SignedField[addr_i[WordLsb+1+:FieldSelW]] && moment_field[ZqMomentW-1];
  assign moment_word = addr_i[WordLsb] ?
      {{(2 * DataW - ZqMomentW) {moment_sign}}, moment_field[ZqMomentW-1:DataW]} :
      moment_field[DataW-1:0];

  always_comb begin
    plain_rdata = '0;
    unique case (sel)
      SelCtrl: plain_rdata[CtrlFreeze] = freeze_q;
      SelStatus: plain_rdata[2:0] = {freeze_q, status_i.clearing_hist, status_i.clearing_moments};
      SelHistSelect: begin
        plain_rdata[ZqChannelW-1:0] = hist_channel_q;
        plain_rdata[SelectStateLsb+:ZqPrepW] = hist_state_q;
      end
      SelHistOffset: plain_rdata = {offset_q_q, offset_i_q};
      SelHistShift: begin
        plain_rdata[ZqHistShiftW-1:0] = shift_i_q;
        plain_rdata[ShiftQLsb+:ZqHistShiftW] = shift_q_q;
      end
      SelCaptureCtrl: begin
        plain_rdata[CaptureFilter] = capture_filter_q;
        plain_rdata[CaptureChannelLsb+:ZqChannelW] = capture_channel_q;
      end
      SelCaptureStatus: begin
        plain_rdata[ZqCaptureCountW-1:0] = status_i.capture_count;
        plain_rdata[CaptureRunning] = status_i.capture_running;
      end
      SelMomentSelect: begin
        plain_rdata[ZqChannelW-1:0] = moment_channel_q;
        plain_rdata[SelectStateLsb+:ZqPrepW] = moment_state_q;
      end
      SelMoment: plain_rdata = moment_word;
      default: plain_rdata = '0;
    endcase
  end

  // RESPONSE DATA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      rdata_q   <= '0;
    end else begin
      if (ram_access) begin
        pending_q <= 1'b1;
      end else if (rd_rsp_i.done) begin
        pending_q <= 1'b0;
      end
      if (req_i && !write_i) begin
        rdata_q <= plain_rdata;
      end else if (rd_rsp_i.done && !write_i) begin
        rdata_q <= (sel == SelHist) ? rd_rsp_i.bin : capture_word;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_q <= '0;
    end else if (rd_rsp_i.done && write_i) begin
      snapshot_q <= rd_rsp_i.moment;
    end
  end

  assign ready_o = !pending_q;
  assign rdata_o = rdata_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_done_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_i.done |-> pending_q)
  else $error("zq_regfile_stats: statistics read answered with none outstanding");

  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !pending_q && !apply_q)
  else $error("zq_regfile_stats: access while the last one is outstanding");

  a_apply_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_q && !resp_start_i |=> apply_q)
  else $error("zq_regfile_stats: committed write dropped before its response");

  a_start_pulses :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_moments_q || clear_hist_q || arm_q |=> !clear_moments_q && !clear_hist_q && !arm_q)
  else $error("zq_regfile_stats: clear or arm longer than one cycle");
`endif

endmodule
