// ============================================================================
// hce_seq.v  Staging and pending tap sets, host commits
// ============================================================================

module hce_seq (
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
  localparam CW = HCE_COUNT_WIDTH;
  localparam HW = CW / 2;
  localparam TFW = HCE_TF_WIDTH;
  localparam RW = HCE_REC_WIDTH;
  localparam STAGE_WORDS = HCE_TAPS * HCE_REC_WORDS;
  localparam STAGE_SLOTS = (1 << HCE_TAP_BITS) * HCE_REC_WORDS;

  localparam [DW-1:0] LEAD = HCE_COMMIT_LEAD;
  localparam [DW-1:0] LANES = HCE_LANES;

  // ---------------------------------------------------------------------------
  // Request kinds
  // ---------------------------------------------------------------------------
  localparam [2:0] KIND_NONE = 3'd0;
  localparam [2:0] KIND_COMMIT_LO = 3'd1;
  localparam [2:0] KIND_COMMIT_HI = 3'd2;
  localparam [2:0] KIND_COMMIT_CTRL = 3'd3;
  localparam [2:0] KIND_SEQ_STATE = 3'd4;
  localparam [2:0] KIND_STAGE = 3'd5;
  localparam [2:0] KIND_PLAYBACK = 3'd6;

  // ---------------------------------------------------------------------------
  // Stored bits of each record word
  // ---------------------------------------------------------------------------
  // Reserved fields are not stored, so they read as zero.
  localparam [RW-1:0] WORD_MASKS = {
    32'hFFFF_FFFF,  // TIME_HI
    32'hFFFF_FFFF,  // TIME_LO
    32'hFFFF_FFFF,  // RESERVED
    32'hFFFF_FFFF,  // POFFSET
    32'h000F_FFFF,  // OFFSET1
    32'h000F_FFFF,  // OFFSET0
    32'h0000_FFFF,  // RAMP
    32'hFFFF_FFFF,  // STEP_Q
    32'hFFFF_FFFF,  // STEP_I
    32'hFFFF_FFFF,  // GAIN
    32'hFFFF_FFFF,  // FREQ
    32'hFFFF_FFFF,  // PHASE
    32'hFFFF_FFFF,  // RATE
    32'h001F_FFFF,  // DELAY_HI
    32'hFFFF_FFFF,  // DELAY_LO
    32'hC00F_017F  // CONTROL
  };

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CW-1:0] regs_count;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire host_req;
  input wire host_we;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] host_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DW-1:0] host_wdata;
  input wire [CW-1:0] host_count;
  output reg host_ack;
  output reg [DW-1:0] host_rdata;
  output reg host_err;
  // Playback start on trigger is not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  input wire regs_trig;
  input wire [CW-1:0] regs_trig_time;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [HCE_TAPS*TFW-1:0] seq_pend_fields;
  output wire [HCE_TAPS-1:0] seq_pend_mask;
  output wire seq_pend_valid;
  output reg seq_apply;
  output reg [HCE_LANE_BITS-1:0] seq_apply_lane;
  output reg seq_ev_late;
  output reg seq_ev_busy;
  output reg seq_ev_prog_err;
  output wire seq_ev_underrun;
  output reg seq_ev_commit;
  output wire seq_ev_bank0_free;
  output wire seq_ev_bank1_free;
  output wire seq_ev_play_end;

  // Playback events stay low until playback is built
  assign seq_ev_underrun   = 1'b0;
  assign seq_ev_bank0_free = 1'b0;
  assign seq_ev_bank1_free = 1'b0;
  assign seq_ev_play_end   = 1'b0;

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
  // Request decode, stage 1
  // ---------------------------------------------------------------------------
  reg [2:0] host_kind;
  always @(*) begin
    host_kind = KIND_NONE;
    if (host_addr[AW-1]) begin
      host_kind = KIND_PLAYBACK;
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
        3'd0, 3'd1, 3'd2, 3'd4, 3'd5: host_kind = KIND_PLAYBACK;
        default:                      host_kind = KIND_NONE;
      endcase
    end
  end

  reg req_s1_q;
  reg req_s2_q;
  reg req_we_q;
  reg [2:0] req_kind_q;
  reg [HCE_TAP_BITS-1:0] req_tap_q;
  reg [3:0] req_word_q;
  reg [DW-1:0] req_wdata_q;
  reg [HW-1:0] req_count_hi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_s1_q <= 1'b0;
      req_s2_q <= 1'b0;
    end else begin
      req_s1_q <= host_req;
      req_s2_q <= req_s1_q;
    end
  end

  always @(posedge clk) begin
    if (host_req) begin
      req_we_q       <= host_we;
      req_kind_q     <= host_kind;
      req_tap_q      <= host_addr[9:6];
      req_word_q     <= host_addr[5:2];
      req_wdata_q    <= host_wdata;
      req_count_hi_q <= host_count[CW-1:HW];
    end
  end

  // ---------------------------------------------------------------------------
  // Commit timing compares
  // ---------------------------------------------------------------------------
  // Both differences D = T - 4k are formed low half first, then high half
  // with the borrow, and only then compared with the lead.
  reg [HW-1:0] commit_lo_q;
  reg [HW-1:0] commit_hi_q;
  reg [CW-1:0] pend_time_q;

  reg [HW:0] reg_diff_lo_q;
  reg [HW:0] pend_diff_lo_q;
  reg reg_neg_q;
  reg reg_hi_zero_q;
  reg reg_lo_below_lead_q;
  reg pend_neg_q;
  reg pend_hi_zero_q;
  reg pend_lo_below_lead_q;
  reg pend_lo_below_lanes_q;

  wire [HW:0] reg_diff_hi = {1'b0, commit_hi_q} - {1'b0, req_count_hi_q} -
      {{HW{1'b0}}, reg_diff_lo_q[HW]};
  wire [HW:0] pend_diff_hi = {1'b0, pend_time_q[CW-1:HW]} - {1'b0, req_count_hi_q} -
      {{HW{1'b0}}, pend_diff_lo_q[HW]};

  always @(posedge clk) begin
    if (host_req) begin
      reg_diff_lo_q  <= {1'b0, commit_lo_q} - {1'b0, host_count[HW-1:0]};
      pend_diff_lo_q <= {1'b0, pend_time_q[HW-1:0]} - {1'b0, host_count[HW-1:0]};
    end
    if (req_s1_q) begin
      reg_neg_q             <= reg_diff_hi[HW];
      reg_hi_zero_q         <= (reg_diff_hi == {(HW + 1) {1'b0}});
      reg_lo_below_lead_q   <= (reg_diff_lo_q[HW-1:0] < LEAD);
      pend_neg_q            <= pend_diff_hi[HW];
      pend_hi_zero_q        <= (pend_diff_hi == {(HW + 1) {1'b0}});
      pend_lo_below_lead_q  <= (pend_diff_lo_q[HW-1:0] < LEAD);
      pend_lo_below_lanes_q <= (pend_diff_lo_q[HW-1:0] < LANES);
    end
  end

  // A commit still counts as pending in clock k until k reaches floor(T / 4)
  reg pend_live_q;
  wire commit_late = reg_neg_q | (reg_hi_zero_q & reg_lo_below_lead_q);
  wire pend_ahead = pend_live_q & ~pend_neg_q & ~(pend_hi_zero_q & pend_lo_below_lanes_q);
  wire pend_outside_lead = pend_live_q & ~pend_neg_q & ~(pend_hi_zero_q & pend_lo_below_lead_q);

  // ---------------------------------------------------------------------------
  // Request execution, stage 3
  // ---------------------------------------------------------------------------
  wire exec = req_s2_q;
  wire exec_write = exec & req_we_q;
  wire ctrl_write = exec_write && (req_kind_q == KIND_COMMIT_CTRL);
  wire cancel_write = ctrl_write & req_wdata_q[HCE_COMMIT_CANCEL];
  wire commit_write = ctrl_write & ~req_wdata_q[HCE_COMMIT_CANCEL];
  wire commit_busy = commit_write & pend_ahead;
  wire commit_refused_late = commit_write & ~pend_ahead & commit_late;
  wire commit_accept = commit_write & ~pend_ahead & ~commit_late;
  wire cancel_drop = cancel_write & pend_outside_lead;
  wire stage_write = exec_write && (req_kind_q == KIND_STAGE);

  reg [HCE_TAPS*RW-1:0] stage_q;
  wire [DW-1:0] stage_entry[0:STAGE_SLOTS-1];
  wire [DW-1:0] stage_word = stage_entry[{req_tap_q, req_word_q}];

  reg [DW-1:0] exec_rdata;
  reg exec_err;
  reg exec_prog_err;
  always @(*) begin
    exec_rdata    = {DW{1'b0}};
    exec_err      = 1'b0;
    exec_prog_err = 1'b0;
    case (req_kind_q)
      KIND_COMMIT_LO:   exec_rdata = commit_lo_q;
      KIND_COMMIT_HI:   exec_rdata = commit_hi_q;
      KIND_COMMIT_CTRL: exec_err = commit_busy | commit_refused_late;
      KIND_SEQ_STATE: begin
        exec_rdata[HCE_SEQ_PENDING] = pend_ahead;
        exec_err = req_we_q;
      end
      KIND_STAGE:       exec_rdata = stage_word;
      KIND_PLAYBACK: begin
        exec_err      = 1'b1;
        exec_prog_err = req_we_q;
      end
      default:          exec_err = 1'b1;
    endcase
    if (req_we_q || exec_err) begin
      exec_rdata = {DW{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_ack        <= 1'b0;
      host_rdata      <= {DW{1'b0}};
      host_err        <= 1'b0;
      seq_ev_late     <= 1'b0;
      seq_ev_busy     <= 1'b0;
      seq_ev_prog_err <= 1'b0;
      commit_lo_q     <= {HW{1'b0}};
      commit_hi_q     <= {HW{1'b0}};
    end else begin
      host_ack        <= exec;
      seq_ev_late     <= commit_refused_late;
      seq_ev_busy     <= commit_busy;
      seq_ev_prog_err <= exec & exec_prog_err;
      if (exec) begin
        host_rdata <= exec_rdata;
        host_err   <= exec_err;
      end
      if (exec_write && req_kind_q == KIND_COMMIT_LO) begin
        commit_lo_q <= req_wdata_q;
      end
      if (exec_write && req_kind_q == KIND_COMMIT_HI) begin
        commit_hi_q <= req_wdata_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Staging set
  // ---------------------------------------------------------------------------
  genvar stage_tap;
  genvar stage_word_index;
  genvar spare_slot;
  generate
    for (stage_tap = 0; stage_tap < HCE_TAPS; stage_tap = stage_tap + 1) begin : g_stage_tap
      for (
          stage_word_index = 0;
          stage_word_index < HCE_REC_WORDS;
          stage_word_index = stage_word_index + 1
      ) begin : g_stage_word
        localparam ENTRY = stage_tap * HCE_REC_WORDS + stage_word_index;
        localparam [DW-1:0] MASK = WORD_MASKS[stage_word_index*DW+:DW];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            stage_q[ENTRY*DW+:DW] <= {DW{1'b0}};
          end else if (stage_write && req_tap_q == stage_tap && req_word_q == stage_word_index) begin
            stage_q[ENTRY*DW+:DW] <= req_wdata_q & MASK;
          end
        end

        assign stage_entry[ENTRY] = stage_q[ENTRY*DW+:DW];
      end
    end

    // Tap numbers 12 to 15 are never decoded as staging
    for (
        spare_slot = STAGE_WORDS; spare_slot < STAGE_SLOTS; spare_slot = spare_slot + 1
    ) begin : g_stage_spare
      assign stage_entry[spare_slot] = {DW{1'b0}};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Pending set
  // ---------------------------------------------------------------------------
  reg [HCE_TAPS*TFW-1:0] pend_fields_q;
  reg [HCE_TAPS-1:0] pend_mask_q;
  reg pend_armed_q;

  genvar tap;
  generate
    for (tap = 0; tap < HCE_TAPS; tap = tap + 1) begin : g_pend
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_fields_q[tap*TFW+:TFW] <= {TFW{1'b0}};
        end else if (commit_accept && req_wdata_q[tap]) begin
          pend_fields_q[tap*TFW+:TFW] <= pack_fields(stage_q[tap*RW+:RW]);
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_mask_q  <= {HCE_TAPS{1'b0}};
      pend_time_q  <= {CW{1'b0}};
      pend_live_q  <= 1'b0;
      pend_armed_q <= 1'b0;
    end else begin
      if (commit_accept) begin
        pend_mask_q  <= req_wdata_q[HCE_TAPS-1:0];
        pend_time_q  <= {commit_hi_q, commit_lo_q};
        pend_live_q  <= 1'b1;
        pend_armed_q <= 1'b1;
      end else if (cancel_drop) begin
        pend_live_q  <= 1'b0;
        pend_armed_q <= 1'b0;
      end else if (seq_apply) begin
        pend_armed_q <= 1'b0;
      end
    end
  end

  assign seq_pend_fields = pend_fields_q;
  assign seq_pend_mask   = pend_mask_q;
  assign seq_pend_valid  = pend_armed_q;

  // ---------------------------------------------------------------------------
  // Apply timing
  // ---------------------------------------------------------------------------
  // The count seen at E(m) is 4m, so a match registered at E(floor(T / 4))
  // gives the apply pulse two registers later, at E(floor(T / 4) + 2).
  reg apply_lo_match_q;
  reg apply_hi_match_q;
  reg apply_hit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_lo_match_q <= 1'b0;
      apply_hi_match_q <= 1'b0;
      apply_hit_q      <= 1'b0;
      seq_apply        <= 1'b0;
      seq_apply_lane   <= {HCE_LANE_BITS{1'b0}};
      seq_ev_commit    <= 1'b0;
    end else begin
      apply_lo_match_q <= pend_armed_q &&
          (regs_count[HW+HCE_LANE_BITS-1:HCE_LANE_BITS] == pend_time_q[HW+HCE_LANE_BITS-1:HCE_LANE_BITS]);
      apply_hi_match_q <= pend_armed_q &&
          (regs_count[CW-1:HW+HCE_LANE_BITS] == pend_time_q[CW-1:HW+HCE_LANE_BITS]);
      apply_hit_q <= pend_armed_q & apply_lo_match_q & apply_hi_match_q;
      seq_apply <= pend_armed_q & apply_hit_q;
      seq_ev_commit <= pend_armed_q & apply_hit_q;
      seq_apply_lane <= pend_time_q[HCE_LANE_BITS-1:0];
    end
  end

endmodule
