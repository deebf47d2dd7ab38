// ============================================================================
// hce_seq.v  Staging and pending tap sets, commits and playback
// ============================================================================

module hce_seq #(
    parameter TAPS         = 12,
    parameter GROUP_MAX    = 12,
    parameter BANK_RECORDS = 128,
    parameter TIME_WIDTH   = 64
) (
    clk,
    rst_n,
    regs_count,
    host_req,
    host_we,
    host_addr,
    host_wdata,
    host_count,
    host_ack,
    host_rdata,
    host_err,
    regs_trig,
    regs_trig_time,
    seq_pend_fields,
    seq_pend_mask,
    seq_pend_valid,
    seq_apply,
    seq_apply_lane,
    seq_ev_late,
    seq_ev_busy,
    seq_ev_prog_err,
    seq_ev_underrun,
    seq_ev_commit,
    seq_ev_bank0_free,
    seq_ev_bank1_free,
    seq_ev_play_end
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_regmap.vh"
  `include "hce_record.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = HCE_ADDR_WIDTH;
  localparam DW = HCE_DATA_WIDTH;
  localparam TW = TIME_WIDTH;
  localparam HW = TIME_WIDTH / 2;
  localparam TFW = HCE_TF_WIDTH;
  localparam RW = HCE_REC_WIDTH;
  localparam RECORD_BITS = $clog2(BANK_RECORDS);
  localparam COUNT_BITS = 8;

  localparam [HW-1:0] LEAD = HCE_COMMIT_LEAD;
  localparam [HW-1:0] LANES = HCE_LANES;
  localparam [COUNT_BITS:0] COUNT_MAX = BANK_RECORDS;

  // ---------------------------------------------------------------------------
  // Request kinds
  // ---------------------------------------------------------------------------
  localparam [3:0] KIND_NONE = 4'd0;
  localparam [3:0] KIND_COMMIT_LO = 4'd1;
  localparam [3:0] KIND_COMMIT_HI = 4'd2;
  localparam [3:0] KIND_COMMIT_CTRL = 4'd3;
  localparam [3:0] KIND_SEQ_STATE = 4'd4;
  localparam [3:0] KIND_STAGE = 4'd5;
  localparam [3:0] KIND_PLAY_CTRL = 4'd6;
  localparam [3:0] KIND_BANK_ARM = 4'd7;
  localparam [3:0] KIND_START_LO = 4'd8;
  localparam [3:0] KIND_START_HI = 4'd9;
  localparam [3:0] KIND_RAM = 4'd10;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TW-1:0] regs_count;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire host_req;
  input wire host_we;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] host_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DW-1:0] host_wdata;
  input wire [TW-1:0] host_count;
  output reg host_ack;
  output reg [DW-1:0] host_rdata;
  output reg host_err;
  input wire regs_trig;
  input wire [TW-1:0] regs_trig_time;
  output wire [TAPS*TFW-1:0] seq_pend_fields;
  output wire [TAPS-1:0] seq_pend_mask;
  output wire seq_pend_valid;
  output reg seq_apply;
  output reg [HCE_LANE_BITS-1:0] seq_apply_lane;
  output wire seq_ev_late;
  output wire seq_ev_busy;
  output wire seq_ev_prog_err;
  output wire seq_ev_underrun;
  output wire seq_ev_commit;
  output wire seq_ev_bank0_free;
  output wire seq_ev_bank1_free;
  output wire seq_ev_play_end;

  // ---------------------------------------------------------------------------
  // Field packing
  // ---------------------------------------------------------------------------
  function [HCE_OFFSET_WIDTH-1:0] offset_limit;
    input [HCE_OFFSET_WIDTH-1:0] offset;
    begin
      offset_limit = (offset > HCE_OFFSET_MAX) ? HCE_OFFSET_MAX : offset;
    end
  endfunction

  function [TFW-1:0] pack_fields;
    input [RW-1:0] record;
    reg [DW-1:0] word[0:HCE_REC_WORDS-1];
    integer index;
    begin
      for (index = 0; index < HCE_REC_WORDS; index = index + 1) begin
        word[index] = record[index*DW+:DW];
      end
      pack_fields = {TFW{1'b0}};
      pack_fields[HCE_TF_LOAD_LSB+:HCE_TF_LOAD_WIDTH] = word[HCE_W_CONTROL][HCE_TF_LOAD_WIDTH-1:0];
      pack_fields[HCE_TF_ENABLE_LSB] = word[HCE_W_CONTROL][HCE_C_ENABLE];
      pack_fields[HCE_TF_DELAY_LSB+:HCE_DELAY_WIDTH] = {
        word[HCE_W_DELAY_HI][HCE_DELAY_WIDTH-DW-1:0], word[HCE_W_DELAY_LO]
      };
      pack_fields[HCE_TF_RATE_LSB+:HCE_RATE_WIDTH] = word[HCE_W_RATE];
      pack_fields[HCE_TF_PHASE_LSB+:HCE_PHASE_WIDTH] = word[HCE_W_PHASE];
      pack_fields[HCE_TF_FREQ_LSB+:HCE_FREQ_WIDTH] = word[HCE_W_FREQ];
      pack_fields[HCE_TF_GAIN_I_LSB+:HCE_GAIN_WIDTH] = word[HCE_W_GAIN][HCE_GAIN_WIDTH-1:0];
      pack_fields[HCE_TF_GAIN_Q_LSB+:HCE_GAIN_WIDTH] = word[HCE_W_GAIN][DW-1:HCE_GAIN_WIDTH];
      pack_fields[HCE_TF_STEP_I_LSB+:HCE_GAIN_ACC_WIDTH] = word[HCE_W_STEP_I];
      pack_fields[HCE_TF_STEP_Q_LSB+:HCE_GAIN_ACC_WIDTH] = word[HCE_W_STEP_Q];
      pack_fields[HCE_TF_RAMP_LSB+:HCE_RAMP_WIDTH] = word[HCE_W_RAMP][HCE_RAMP_WIDTH-1:0];
      pack_fields[HCE_TF_OFFSET0_LSB+:HCE_OFFSET_WIDTH] =
          offset_limit(word[HCE_W_OFFSET0][HCE_OFFSET_WIDTH-1:0]);
      pack_fields[HCE_TF_OFFSET1_LSB+:HCE_OFFSET_WIDTH] =
          offset_limit(word[HCE_W_OFFSET1][HCE_OFFSET_WIDTH-1:0]);
      pack_fields[HCE_TF_POFFSET0_LSB+:HCE_POFFSET_WIDTH] =
          word[HCE_W_POFFSET][HCE_POFFSET_WIDTH-1:0];
      pack_fields[HCE_TF_POFFSET1_LSB+:HCE_POFFSET_WIDTH] =
          word[HCE_W_POFFSET][DW-1:HCE_POFFSET_WIDTH];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------
  reg [3:0] host_kind;
  always @(*) begin
    host_kind = KIND_NONE;
    if (host_addr[AW-1]) begin
      host_kind = KIND_RAM;
    end else if (host_addr[AW-1:10] == HCE_REG_STAGE_BASE[AW-1:10] && host_addr[9:8] != 2'b11) begin
      host_kind = KIND_STAGE;
    end else if (host_addr[AW-1:4] == HCE_REG_COMMIT_LO[AW-1:4]) begin
      case (host_addr[3:2])
        2'd0:    host_kind = KIND_COMMIT_LO;
        2'd1:    host_kind = KIND_COMMIT_HI;
        2'd2:    host_kind = KIND_COMMIT_CTRL;
        default: host_kind = KIND_SEQ_STATE;
      endcase
    end else if (host_addr[AW-1:5] == HCE_REG_PLAY_CTRL[AW-1:5]) begin
      case (host_addr[4:2])
        3'd0:    host_kind = KIND_PLAY_CTRL;
        3'd1:    host_kind = KIND_BANK_ARM;
        3'd2:    host_kind = KIND_BANK_ARM;
        3'd4:    host_kind = KIND_START_LO;
        3'd5:    host_kind = KIND_START_HI;
        default: host_kind = KIND_NONE;
      endcase
    end
  end

  reg req_s1_q;
  reg req_s2_q;
  reg req_we_q;
  reg [3:0] req_kind_q;
  reg [HCE_TAP_BITS-1:0] req_tap_q;
  reg [3:0] req_word_q;
  reg req_bank_q;
  reg req_arm_bank_q;
  reg [RECORD_BITS-1:0] req_record_q;
  reg [DW-1:0] req_wdata_q;
  reg [TW-1:0] req_count_q;

  always @(posedge clk) begin
    if (host_req) begin
      req_we_q       <= host_we;
      req_kind_q     <= host_kind;
      req_tap_q      <= host_addr[9:6];
      req_word_q     <= host_addr[5:2];
      req_bank_q     <= host_addr[13];
      req_arm_bank_q <= host_addr[3];
      req_record_q   <= host_addr[6+:RECORD_BITS];
      req_wdata_q    <= host_wdata;
      req_count_q    <= host_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Scenario RAM requests, stage 1
  // ---------------------------------------------------------------------------
  // A RAM access leaves the register pipeline here and is answered when the
  // RAM has served it. A write to a bank the sequencer owns stays in the
  // pipeline and is refused.
  wire [1:0] owned;
  wire [2*BANK_RECORDS-1:0] shadow_last;
  wire [1:0] shadow_change;
  wire ram_done;
  wire [DW-1:0] ram_rdata;

  wire ram_access = req_s1_q && (req_kind_q == KIND_RAM);
  wire ram_refused = ram_access & req_we_q & owned[req_bank_q];
  wire ram_start = ram_access & ~ram_refused;

  wire [COUNT_BITS-1:0] arm_count = req_wdata_q[COUNT_BITS-1:0];
  wire [RECORD_BITS-1:0] arm_last = arm_count[RECORD_BITS-1:0] - 1'b1;
  reg arm_shape_ok_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_s1_q <= 1'b0;
      req_s2_q <= 1'b0;
    end else begin
      req_s1_q <= host_req;
      req_s2_q <= req_s1_q & ~ram_start;
    end
  end

  always @(posedge clk) begin
    if (req_s1_q) begin
      arm_shape_ok_s2 <= (arm_count != {COUNT_BITS{1'b0}}) && ({1'b0, arm_count} <= COUNT_MAX) &&
          shadow_last[{req_arm_bank_q, arm_last}];
    end
  end

  // ---------------------------------------------------------------------------
  // Time compares against the acceptance count
  // ---------------------------------------------------------------------------
  // Each difference D = X - 4k is formed low half first, then high half with
  // the borrow, and only then compared. Both halves of an operand are taken
  // in the same clock, so an operand that changes meanwhile is never mixed.
  reg [HW-1:0] commit_lo_q;
  reg [HW-1:0] commit_hi_q;
  reg [TW-1:0] pend_time_q;
  reg pend_live_q;
  wire [TW-1:0] floor_time;

  wire [2*HW-1:0] commit_time = {commit_hi_q, commit_lo_q};

  reg [HW:0] commit_diff_lo_s1;
  reg [HW-1:0] commit_hi_s1;
  reg [HW:0] pend_diff_lo_s1;
  reg [HW-1:0] pend_hi_s1;
  reg [HW:0] floor_diff_lo_s1;
  reg [HW-1:0] floor_hi_s1;
  reg [HW-1:0] count_hi_s1;

  always @(posedge clk) begin
    commit_diff_lo_s1 <= {1'b0, commit_time[HW-1:0]} - {1'b0, host_count[HW-1:0]};
    commit_hi_s1      <= commit_time[TW-1:HW];
    pend_diff_lo_s1   <= {1'b0, pend_time_q[HW-1:0]} - {1'b0, host_count[HW-1:0]};
    pend_hi_s1        <= pend_time_q[TW-1:HW];
    floor_diff_lo_s1  <= {1'b0, floor_time[HW-1:0]} - {1'b0, host_count[HW-1:0]};
    floor_hi_s1       <= floor_time[TW-1:HW];
    count_hi_s1       <= host_count[TW-1:HW];
  end

  wire [HW:0] commit_diff_hi = {1'b0, commit_hi_s1} - {1'b0, count_hi_s1} -
      {{HW{1'b0}}, commit_diff_lo_s1[HW]};
  wire [HW:0] pend_diff_hi = {1'b0, pend_hi_s1} - {1'b0, count_hi_s1} -
      {{HW{1'b0}}, pend_diff_lo_s1[HW]};
  wire [HW:0] floor_diff_hi = {1'b0, floor_hi_s1} - {1'b0, count_hi_s1} -
      {{HW{1'b0}}, floor_diff_lo_s1[HW]};

  reg commit_late_s2;
  reg pend_neg_s2;
  reg pend_hi_zero_s2;
  reg pend_lo_below_lead_s2;
  reg pend_lo_below_lanes_s2;
  reg floor_outside_s2;

  always @(posedge clk) begin
    commit_late_s2 <= commit_diff_hi[HW] |
        ((commit_diff_hi == {(HW + 1) {1'b0}}) & (commit_diff_lo_s1[HW-1:0] < LEAD));
    pend_neg_s2 <= pend_diff_hi[HW];
    pend_hi_zero_s2 <= (pend_diff_hi == {(HW + 1) {1'b0}});
    pend_lo_below_lead_s2 <= (pend_diff_lo_s1[HW-1:0] < LEAD);
    pend_lo_below_lanes_s2 <= (pend_diff_lo_s1[HW-1:0] < LANES);
    floor_outside_s2 <= ~floor_diff_hi[HW] &
        ~((floor_diff_hi == {(HW + 1) {1'b0}}) & (floor_diff_lo_s1[HW-1:0] < LEAD));
  end

  // A commit still counts as pending in clock k until k reaches floor(T / 4).
  // A group kept after a stop can enter the pending set while a request is
  // on its way, and its time then lies ahead, so for two clocks after a load
  // the compare is not trusted and the commit counts as pending and not
  // cancelable.
  reg [1:0] pend_fresh_q;
  wire pend_recent = |pend_fresh_q;
  wire pend_ahead = pend_live_q &
      (pend_recent | (~pend_neg_s2 & ~(pend_hi_zero_s2 & pend_lo_below_lanes_s2)));
  wire pend_outside_lead = pend_live_q & ~pend_recent & ~pend_neg_s2 &
      ~(pend_hi_zero_s2 & pend_lo_below_lead_s2);

  // ---------------------------------------------------------------------------
  // Request execution
  // ---------------------------------------------------------------------------
  wire play_idle;
  wire play_armed;
  wire play_running;
  wire [TW-1:0] start_time;

  wire exec = req_s2_q;
  wire exec_write = exec & req_we_q;
  wire kind_commit_ctrl = (req_kind_q == KIND_COMMIT_CTRL);
  wire ctrl_write = exec_write & kind_commit_ctrl;
  wire cancel_write = ctrl_write & req_wdata_q[HCE_COMMIT_CANCEL];
  wire commit_write = ctrl_write & ~req_wdata_q[HCE_COMMIT_CANCEL];
  wire commit_playback = commit_write & ~play_idle;
  wire commit_busy = commit_write & play_idle & pend_ahead;
  wire commit_refused_late = commit_write & play_idle & ~pend_ahead & commit_late_s2;
  wire commit_accept = commit_write & play_idle & ~pend_ahead & ~commit_late_s2;
  wire cancel_drop = cancel_write & pend_outside_lead;

  wire stage_request = exec_write && (req_kind_q == KIND_STAGE);
  wire stage_write = stage_request & play_idle;

  wire play_write = exec_write && (req_kind_q == KIND_PLAY_CTRL);
  wire stop_cmd = play_write & req_wdata_q[HCE_PLAY_STOP];
  wire start_request = play_write & ~req_wdata_q[HCE_PLAY_STOP] & req_wdata_q[HCE_PLAY_START];
  wire trigger_request = play_write & ~req_wdata_q[HCE_PLAY_STOP] & ~req_wdata_q[HCE_PLAY_START] &
      req_wdata_q[HCE_PLAY_ARM_TRIG];
  wire play_request = start_request | trigger_request;
  wire play_refused = play_request & (~play_idle | ~owned[0]);
  wire play_busy = play_request & ~play_refused & pend_ahead;
  wire start_cmd = start_request & ~play_refused & ~pend_ahead;
  wire arm_cmd = trigger_request & ~play_refused & ~pend_ahead;

  wire bank_write = exec_write && (req_kind_q == KIND_BANK_ARM);
  wire bank_refused = bank_write & (owned[req_arm_bank_q] | ~arm_shape_ok_s2);
  wire bank_arm_cmd = bank_write & ~bank_refused;

  wire [2*DW-1:0] start_full = {{DW{1'b0}}, {DW{1'b0}}} | start_time;
  wire [DW-1:0] start_lo = start_full[DW-1:0];
  wire [DW-1:0] start_hi = start_full[2*DW-1:DW];

  wire [TAPS*RW-1:0] stage_record;
  wire [DW-1:0] stage_word;

  reg [DW-1:0] exec_rdata;
  reg exec_err;
  reg exec_prog_err;
  always @(*) begin
    exec_rdata    = {DW{1'b0}};
    exec_err      = 1'b0;
    exec_prog_err = 1'b0;
    case (req_kind_q)
      KIND_COMMIT_LO: exec_rdata = commit_lo_q;
      KIND_COMMIT_HI: exec_rdata = commit_hi_q;
      KIND_COMMIT_CTRL: begin
        exec_err      = commit_playback | commit_busy | commit_refused_late;
        exec_prog_err = commit_playback;
      end
      KIND_SEQ_STATE: begin
        exec_rdata[HCE_SEQ_PENDING]   = pend_ahead;
        exec_rdata[HCE_SEQ_ARMED]     = play_armed;
        exec_rdata[HCE_SEQ_RUNNING]   = play_running;
        exec_rdata[HCE_SEQ_BANK0_SEQ] = owned[0];
        exec_rdata[HCE_SEQ_BANK1_SEQ] = owned[1];
        exec_err                      = req_we_q;
      end
      KIND_STAGE: begin
        exec_rdata    = stage_word;
        exec_err      = stage_request & ~play_idle;
        exec_prog_err = stage_request & ~play_idle;
      end
      KIND_PLAY_CTRL: begin
        exec_err      = play_refused | play_busy;
        exec_prog_err = play_refused;
      end
      KIND_BANK_ARM: begin
        exec_err      = bank_refused;
        exec_prog_err = bank_refused;
      end
      KIND_START_LO: begin
        exec_rdata = start_lo;
        exec_err   = req_we_q;
      end
      KIND_START_HI: begin
        exec_rdata = start_hi;
        exec_err   = req_we_q;
      end
      KIND_RAM: begin
        exec_err      = 1'b1;
        exec_prog_err = 1'b1;
      end
      default:        exec_err = 1'b1;
    endcase
    if (req_we_q || exec_err) begin
      exec_rdata = {DW{1'b0}};
    end
  end

  reg  late_q;
  reg  busy_q;
  reg  prog_err_q;
  wire group_late_event;
  wire overflow_event;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_ack    <= 1'b0;
      host_rdata  <= {DW{1'b0}};
      host_err    <= 1'b0;
      late_q      <= 1'b0;
      busy_q      <= 1'b0;
      prog_err_q  <= 1'b0;
      commit_lo_q <= {HW{1'b0}};
      commit_hi_q <= {HW{1'b0}};
    end else begin
      host_ack   <= exec | ram_done;
      late_q     <= commit_refused_late | group_late_event;
      busy_q     <= commit_busy | play_busy;
      prog_err_q <= exec & exec_prog_err;
      if (exec) begin
        host_rdata <= exec_rdata;
        host_err   <= exec_err;
      end else if (ram_done) begin
        host_rdata <= req_we_q ? {DW{1'b0}} : ram_rdata;
        host_err   <= 1'b0;
      end
      if (exec_write && req_kind_q == KIND_COMMIT_LO) begin
        commit_lo_q <= req_wdata_q[HW-1:0];
      end
      if (exec_write && req_kind_q == KIND_COMMIT_HI) begin
        commit_hi_q <= req_wdata_q[HW-1:0];
      end
    end
  end

  assign seq_ev_late     = late_q;
  assign seq_ev_busy     = busy_q;
  assign seq_ev_prog_err = prog_err_q | overflow_event;

  // ---------------------------------------------------------------------------
  // Scenario RAM
  // ---------------------------------------------------------------------------
  wire fetch_req;
  wire fetch_bank;
  wire [RECORD_BITS-1:0] fetch_record;
  wire fetch_grant;
  wire [RW-1:0] fetch_data;

  hce_seq_ram #(
      .BANK_RECORDS(BANK_RECORDS)
  ) u_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .host_start   (ram_start),
      .host_write   (req_we_q),
      .host_bank    (req_bank_q),
      .host_record  (req_record_q),
      .host_word    (req_word_q),
      .host_wdata   (req_wdata_q),
      .host_done    (ram_done),
      .host_rdata   (ram_rdata),
      .fetch_req    (fetch_req),
      .fetch_bank   (fetch_bank),
      .fetch_record (fetch_record),
      .fetch_grant  (fetch_grant),
      .fetch_data   (fetch_data),
      .shadow_last  (shadow_last),
      .shadow_change(shadow_change)
  );

  // ---------------------------------------------------------------------------
  // Staging set
  // ---------------------------------------------------------------------------
  // Staging is cleared when the sequencer takes it and when it hands it back
  wire play_leave;
  wire stage_clear = start_cmd | arm_cmd | play_leave;
  wire record_write;
  wire [HCE_TAP_BITS-1:0] record_tap;
  wire [RW-1:0] record_data;

  hce_seq_stage #(
      .TAPS(TAPS)
  ) u_stage (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (stage_clear),
      .word_write  (stage_write),
      .word_tap    (req_tap_q),
      .word_index  (req_word_q),
      .word_data   (req_wdata_q),
      .record_write(record_write),
      .record_tap  (record_tap),
      .record_data (record_data),
      .stage_record(stage_record)
  );

  // Tap numbers from TAPS up read as zero
  localparam STAGE_SLOTS = 1 << HCE_TAP_BITS;
  wire [STAGE_SLOTS*RW-1:0] stage_slots = {{((STAGE_SLOTS - TAPS) * RW) {1'b0}}, stage_record};
  wire [RW-1:0] stage_read_record = stage_slots[req_tap_q*RW+:RW];
  assign stage_word = stage_read_record[req_word_q*DW+:DW];

  // ---------------------------------------------------------------------------
  // Group fetch and playback control
  // ---------------------------------------------------------------------------
  wire play_start;
  wire fetch_run;
  wire fetch_kill;
  wire [COUNT_BITS-1:0] count0;
  wire [COUNT_BITS-1:0] count1;
  wire take;
  wire staged;
  wire [TAPS-1:0] group_mask;
  wire [TW-1:0] group_time;
  wire group_late;
  wire group_end_bank;
  wire group_last;
  wire group_bank;
  wire group_overflow;
  wire fetch_busy;

  hce_seq_fetch #(
      .TAPS        (TAPS),
      .GROUP_MAX   (GROUP_MAX),
      .BANK_RECORDS(BANK_RECORDS),
      .TIME_WIDTH  (TIME_WIDTH)
  ) u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .play_start    (play_start),
      .start_time    (start_time),
      .fetch_run     (fetch_run),
      .fetch_kill    (fetch_kill),
      .owned         (owned),
      .count0        (count0),
      .count1        (count1),
      .shadow_last   (shadow_last),
      .shadow_change (shadow_change),
      .fetch_req     (fetch_req),
      .fetch_bank    (fetch_bank),
      .fetch_record  (fetch_record),
      .fetch_grant   (fetch_grant),
      .fetch_data    (fetch_data),
      .record_write  (record_write),
      .record_tap    (record_tap),
      .record_data   (record_data),
      .take          (take),
      .staged        (staged),
      .group_mask    (group_mask),
      .group_time    (group_time),
      .group_late    (group_late),
      .group_end_bank(group_end_bank),
      .group_last    (group_last),
      .group_bank    (group_bank),
      .group_overflow(group_overflow),
      .busy          (fetch_busy),
      .floor_time    (floor_time)
  );

  reg pend_armed_q;
  reg pend_group_q;
  reg pend_bank_q;
  reg pend_end_bank_q;
  reg pend_last_q;
  reg pend_drain_q;
  reg slot_done_q;
  wire transfer;
  wire transfer_drain;
  wire slot_mark_drain;
  wire slot_kill;
  wire [1:0] ev_bank_free;

  hce_seq_play #(
      .TIME_WIDTH(TIME_WIDTH)
  ) u_play (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_cmd      (start_cmd),
      .arm_cmd        (arm_cmd),
      .stop_cmd       (stop_cmd),
      .bank_arm_cmd   (bank_arm_cmd),
      .bank_arm_bank  (req_arm_bank_q),
      .bank_arm_count (arm_count),
      .command_count  (req_count_q),
      .floor_outside  (floor_outside_s2),
      .regs_trig      (regs_trig),
      .regs_trig_time (regs_trig_time),
      .slot_armed     (pend_armed_q),
      .slot_group     (pend_group_q),
      .slot_time      (pend_time_q),
      .slot_bank      (pend_bank_q),
      .slot_end_bank  (pend_end_bank_q),
      .slot_last      (pend_last_q),
      .slot_drain     (pend_drain_q),
      .slot_done      (slot_done_q),
      .fetch_staged   (staged),
      .fetch_overflow (group_overflow),
      .fetch_busy     (fetch_busy),
      .play_armed     (play_armed),
      .play_running   (play_running),
      .play_idle      (play_idle),
      .owned          (owned),
      .count0         (count0),
      .count1         (count1),
      .start_time     (start_time),
      .play_start     (play_start),
      .fetch_run      (fetch_run),
      .fetch_kill     (fetch_kill),
      .transfer       (transfer),
      .transfer_drain (transfer_drain),
      .take           (take),
      .slot_mark_drain(slot_mark_drain),
      .slot_kill      (slot_kill),
      .play_leave     (play_leave),
      .ev_bank_free   (ev_bank_free),
      .ev_play_end    (seq_ev_play_end),
      .ev_underrun    (seq_ev_underrun),
      .ev_overflow    (overflow_event)
  );

  assign seq_ev_bank0_free = ev_bank_free[0];
  assign seq_ev_bank1_free = ev_bank_free[1];

  // ---------------------------------------------------------------------------
  // Pending set
  // ---------------------------------------------------------------------------
  // A host commit and a scenario group fill the pending set from staging in
  // the same way, and only a group that is not late is applied.
  reg [TAPS*TFW-1:0] pend_fields_q;
  reg [TAPS-1:0] pend_mask_q;
  reg pend_commit_q;
  reg pend_late_q;

  wire pend_load = commit_accept | transfer;
  wire [TAPS-1:0] load_mask = commit_accept ? req_wdata_q[TAPS-1:0] : group_mask;
  wire apply_now;

  wire [TAPS*TFW-1:0] stage_fields;

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_pend
      assign stage_fields[tap*TFW+:TFW] = pack_fields(stage_record[tap*RW+:RW]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_fields_q[tap*TFW+:TFW] <= {TFW{1'b0}};
        end else if (pend_load && load_mask[tap]) begin
          pend_fields_q[tap*TFW+:TFW] <= stage_fields[tap*TFW+:TFW];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_fresh_q <= 2'b00;
    end else begin
      pend_fresh_q <= {pend_fresh_q[0], pend_load};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_mask_q     <= {TAPS{1'b0}};
      pend_time_q     <= {TW{1'b0}};
      pend_live_q     <= 1'b0;
      pend_armed_q    <= 1'b0;
      pend_commit_q   <= 1'b0;
      pend_group_q    <= 1'b0;
      pend_late_q     <= 1'b0;
      pend_bank_q     <= 1'b0;
      pend_end_bank_q <= 1'b0;
      pend_last_q     <= 1'b0;
      pend_drain_q    <= 1'b0;
    end else begin
      if (commit_accept) begin
        pend_mask_q   <= load_mask;
        pend_time_q   <= commit_time[TW-1:0];
        pend_live_q   <= 1'b1;
        pend_armed_q  <= 1'b1;
        pend_commit_q <= 1'b1;
        pend_group_q  <= 1'b0;
        pend_late_q   <= 1'b0;
        pend_drain_q  <= 1'b0;
      end else if (transfer) begin
        pend_mask_q     <= load_mask;
        pend_time_q     <= group_time;
        pend_live_q     <= transfer_drain;
        pend_armed_q    <= 1'b1;
        pend_commit_q   <= ~group_late;
        pend_group_q    <= 1'b1;
        pend_late_q     <= group_late;
        pend_bank_q     <= group_bank;
        pend_end_bank_q <= group_end_bank;
        pend_last_q     <= group_last;
        pend_drain_q    <= transfer_drain;
      end else if (cancel_drop || slot_kill) begin
        pend_live_q  <= 1'b0;
        pend_armed_q <= 1'b0;
      end else if (apply_now) begin
        pend_armed_q <= 1'b0;
      end else if (slot_mark_drain) begin
        pend_live_q  <= 1'b1;
        pend_drain_q <= 1'b1;
      end
    end
  end

  assign seq_pend_fields = pend_fields_q;
  assign seq_pend_mask   = pend_mask_q;
  assign seq_pend_valid  = pend_armed_q & pend_commit_q;

  // ---------------------------------------------------------------------------
  // Apply timing
  // ---------------------------------------------------------------------------
  // The count seen at E(m) is 4m, so a match registered at E(floor(T / 4))
  // gives the apply pulse two registers later, at E(floor(T / 4) + 2). A late
  // group runs through the same compare to its completion sample.
  reg apply_lo_match_q;
  reg apply_hi_match_q;
  reg apply_hit_q;

  assign apply_now = seq_apply | slot_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_lo_match_q <= 1'b0;
      apply_hi_match_q <= 1'b0;
      apply_hit_q      <= 1'b0;
      seq_apply        <= 1'b0;
      seq_apply_lane   <= {HCE_LANE_BITS{1'b0}};
      slot_done_q      <= 1'b0;
    end else begin
      apply_lo_match_q <= pend_armed_q &&
          (regs_count[HW+HCE_LANE_BITS-1:HCE_LANE_BITS] == pend_time_q[HW+HCE_LANE_BITS-1:HCE_LANE_BITS]);
      apply_hi_match_q <= pend_armed_q &&
          (regs_count[TW-1:HW+HCE_LANE_BITS] == pend_time_q[TW-1:HW+HCE_LANE_BITS]);
      apply_hit_q <= pend_armed_q & apply_lo_match_q & apply_hi_match_q;
      seq_apply <= pend_armed_q & apply_hit_q & pend_commit_q & ~slot_kill;
      slot_done_q <= pend_armed_q & apply_hit_q & pend_group_q & ~slot_kill;
      seq_apply_lane <= pend_time_q[HCE_LANE_BITS-1:0];
    end
  end

  assign group_late_event = pend_armed_q & apply_hit_q & pend_group_q & pend_late_q & ~slot_kill;
  assign seq_ev_commit    = seq_apply;

endmodule
