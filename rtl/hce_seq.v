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
    host_wr_valid,
    host_wr_addr,
    host_wr_data,
    host_rd_valid,
    host_rd_addr,
    host_count,
    host_wr_err,
    host_wr_late,
    host_wr_busy,
    host_wr_prog_err,
    host_wr_bank_free,
    host_rd_data,
    host_rd_err,
    host_ram_done,
    host_ram_data,
    regs_trig,
    regs_trig_time,
    seq_pend_fields,
    seq_pend_mask,
    seq_pend_valid,
    seq_apply,
    seq_apply_lane,
    seq_ev_late,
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

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TW-1:0] regs_count;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire host_wr_valid;
  input wire [AW-1:0] host_wr_addr;
  input wire [DW-1:0] host_wr_data;
  input wire host_rd_valid;
  input wire [AW-1:0] host_rd_addr;
  input wire [TW-1:0] host_count;
  output wire host_wr_err;
  output wire host_wr_late;
  output wire host_wr_busy;
  output wire host_wr_prog_err;
  output wire [1:0] host_wr_bank_free;
  output wire [DW-1:0] host_rd_data;
  output wire host_rd_err;
  output wire host_ram_done;
  output wire [DW-1:0] host_ram_data;
  input wire regs_trig;
  input wire [TW-1:0] regs_trig_time;
  output wire [TAPS*TFW-1:0] seq_pend_fields;
  output wire [TAPS-1:0] seq_pend_mask;
  output wire seq_pend_valid;
  output reg seq_apply;
  output reg [HCE_LANE_BITS-1:0] seq_apply_lane;
  output wire seq_ev_late;
  output wire seq_ev_prog_err;
  output wire seq_ev_underrun;
  output wire seq_ev_commit;
  output wire seq_ev_bank0_free;
  output wire seq_ev_bank1_free;
  output wire seq_ev_play_end;

  // ---------------------------------------------------------------------------
  // Budget check
  // ---------------------------------------------------------------------------
  // A cancel or stop that wins over a commit is performed HCE_HOST_DEPTH
  // clocks after acceptance and must reach the pending set before the tap
  // controller takes it, HCE_LAT_APPLY clocks before the commit clock.
  generate
    if (HCE_HOST_DEPTH + HCE_LAT_APPLY > HCE_COMMIT_LEAD / 4) begin : gen_budget_exceeded
      hce_seq_host_lead_exceeded u_lead_exceeded ();
    end
  endgenerate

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
  // Host port
  // ---------------------------------------------------------------------------
  wire play_armed;
  wire play_running;
  wire [1:0] owned;
  wire [2*BANK_RECORDS-1:0] shadow_last;
  wire [1:0] shadow_change;
  wire [TW-1:0] floor_time;
  wire [TW-1:0] start_time;
  wire [TAPS*RW-1:0] stage_record;
  wire transfer;
  reg [TW-1:0] pend_time_q;

  wire commit_accept;
  wire [TAPS-1:0] commit_mask;
  wire [TW-1:0] commit_time;
  wire cancel_drop;
  wire stage_write;
  wire [HCE_TAP_BITS-1:0] stage_tap;
  wire [3:0] stage_word;
  wire [DW-1:0] stage_data;
  wire start_cmd;
  wire arm_cmd;
  wire stop_cmd;
  wire bank_arm_cmd;
  wire bank_arm_bank;
  wire [COUNT_BITS-1:0] bank_arm_count;
  wire [TW-1:0] command_count;
  wire floor_outside;
  wire ram_write;
  wire ram_write_bank;
  wire [RECORD_BITS-1:0] ram_write_record;
  wire [3:0] ram_write_word;
  wire [DW-1:0] ram_write_data;
  wire ram_read;
  wire ram_read_bank;
  wire [RECORD_BITS-1:0] ram_read_record;
  wire [3:0] ram_read_word;

  hce_seq_host #(
      .TAPS        (TAPS),
      .BANK_RECORDS(BANK_RECORDS),
      .TIME_WIDTH  (TIME_WIDTH)
  ) u_host (
      .clk              (clk),
      .rst_n            (rst_n),
      .host_wr_valid    (host_wr_valid),
      .host_wr_addr     (host_wr_addr),
      .host_wr_data     (host_wr_data),
      .host_rd_valid    (host_rd_valid),
      .host_rd_addr     (host_rd_addr),
      .host_count       (host_count),
      .host_wr_err      (host_wr_err),
      .host_wr_late     (host_wr_late),
      .host_wr_busy     (host_wr_busy),
      .host_wr_prog_err (host_wr_prog_err),
      .host_wr_bank_free(host_wr_bank_free),
      .host_rd_data     (host_rd_data),
      .host_rd_err      (host_rd_err),
      .play_armed       (play_armed),
      .play_running     (play_running),
      .owned            (owned),
      .shadow_last      (shadow_last),
      .pend_time        (pend_time_q),
      .floor_time       (floor_time),
      .start_time       (start_time),
      .stage_record     (stage_record),
      .transfer         (transfer),
      .commit_accept    (commit_accept),
      .commit_mask      (commit_mask),
      .commit_time      (commit_time),
      .cancel_drop      (cancel_drop),
      .stage_write      (stage_write),
      .stage_tap        (stage_tap),
      .stage_word       (stage_word),
      .stage_data       (stage_data),
      .start_cmd        (start_cmd),
      .arm_cmd          (arm_cmd),
      .stop_cmd         (stop_cmd),
      .bank_arm_cmd     (bank_arm_cmd),
      .bank_arm_bank    (bank_arm_bank),
      .bank_arm_count   (bank_arm_count),
      .command_count    (command_count),
      .floor_outside    (floor_outside),
      .ram_write        (ram_write),
      .ram_write_bank   (ram_write_bank),
      .ram_write_record (ram_write_record),
      .ram_write_word   (ram_write_word),
      .ram_write_data   (ram_write_data),
      .ram_read         (ram_read),
      .ram_read_bank    (ram_read_bank),
      .ram_read_record  (ram_read_record),
      .ram_read_word    (ram_read_word)
  );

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
      .clk              (clk),
      .rst_n            (rst_n),
      .host_write       (ram_write),
      .host_write_bank  (ram_write_bank),
      .host_write_record(ram_write_record),
      .host_write_word  (ram_write_word),
      .host_write_data  (ram_write_data),
      .host_read        (ram_read),
      .host_read_bank   (ram_read_bank),
      .host_read_record (ram_read_record),
      .host_read_word   (ram_read_word),
      .host_read_done   (host_ram_done),
      .host_read_data   (host_ram_data),
      .fetch_req        (fetch_req),
      .fetch_bank       (fetch_bank),
      .fetch_record     (fetch_record),
      .fetch_grant      (fetch_grant),
      .fetch_data       (fetch_data),
      .shadow_last      (shadow_last),
      .shadow_change    (shadow_change)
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
      .word_tap    (stage_tap),
      .word_index  (stage_word),
      .word_data   (stage_data),
      .record_write(record_write),
      .record_tap  (record_tap),
      .record_data (record_data),
      .stage_record(stage_record)
  );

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
  wire slot_complete;
  wire transfer_drain;
  wire slot_mark_drain;
  wire slot_kill;
  wire [1:0] ev_bank_free;
  wire overflow_event;

  hce_seq_play #(
      .TIME_WIDTH(TIME_WIDTH)
  ) u_play (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_cmd      (start_cmd),
      .arm_cmd        (arm_cmd),
      .stop_cmd       (stop_cmd),
      .bank_arm_cmd   (bank_arm_cmd),
      .bank_arm_bank  (bank_arm_bank),
      .bank_arm_count (bank_arm_count),
      .command_count  (command_count),
      .floor_outside  (floor_outside),
      .regs_trig      (regs_trig),
      .regs_trig_time (regs_trig_time),
      .slot_armed     (pend_armed_q),
      .slot_group     (pend_group_q),
      .slot_time      (pend_time_q),
      .slot_bank      (pend_bank_q),
      .slot_end_bank  (pend_end_bank_q),
      .slot_last      (pend_last_q),
      .slot_drain     (pend_drain_q),
      .slot_complete  (slot_complete),
      .fetch_staged   (staged),
      .fetch_overflow (group_overflow),
      .fetch_busy     (fetch_busy),
      .play_armed     (play_armed),
      .play_running   (play_running),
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
  assign seq_ev_prog_err   = overflow_event;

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
  wire [TAPS-1:0] load_mask = commit_accept ? commit_mask : group_mask;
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
      pend_mask_q     <= {TAPS{1'b0}};
      pend_time_q     <= {TW{1'b0}};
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
        pend_time_q   <= commit_time;
        pend_armed_q  <= 1'b1;
        pend_commit_q <= 1'b1;
        pend_group_q  <= 1'b0;
        pend_late_q   <= 1'b0;
        pend_drain_q  <= 1'b0;
      end else if (transfer) begin
        pend_mask_q     <= load_mask;
        pend_time_q     <= group_time;
        pend_armed_q    <= 1'b1;
        pend_commit_q   <= ~group_late;
        pend_group_q    <= 1'b1;
        pend_late_q     <= group_late;
        pend_bank_q     <= group_bank;
        pend_end_bank_q <= group_end_bank;
        pend_last_q     <= group_last;
        pend_drain_q    <= transfer_drain;
      end else if (cancel_drop || slot_kill) begin
        pend_armed_q <= 1'b0;
      end else if (apply_now) begin
        pend_armed_q <= 1'b0;
      end else if (slot_mark_drain) begin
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
  // gives the hit at E(m + 1) and the apply pulse at E(m + 2). A group
  // completes with the hit, so playback state and its events change at
  // E(m + 2) together with the commit. A late group runs through the same
  // compare to its completion sample.
  reg  apply_lo_match_q;
  reg  apply_hi_match_q;
  reg  apply_hit_q;
  reg  slot_done_q;
  reg  late_q;

  wire slot_hit = pend_armed_q & apply_hit_q & ~slot_kill;
  assign slot_complete = slot_hit & pend_group_q;
  assign apply_now = seq_apply | slot_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_lo_match_q <= 1'b0;
      apply_hi_match_q <= 1'b0;
      apply_hit_q      <= 1'b0;
      seq_apply        <= 1'b0;
      seq_apply_lane   <= {HCE_LANE_BITS{1'b0}};
      slot_done_q      <= 1'b0;
      late_q           <= 1'b0;
    end else begin
      apply_lo_match_q <= pend_armed_q &&
          (regs_count[HW+HCE_LANE_BITS-1:HCE_LANE_BITS] == pend_time_q[HW+HCE_LANE_BITS-1:HCE_LANE_BITS]);
      apply_hi_match_q <= pend_armed_q &&
          (regs_count[TW-1:HW+HCE_LANE_BITS] == pend_time_q[TW-1:HW+HCE_LANE_BITS]);
      apply_hit_q <= pend_armed_q & apply_lo_match_q & apply_hi_match_q;
      seq_apply <= slot_hit & pend_commit_q;
      slot_done_q <= slot_complete;
      late_q <= slot_complete & pend_late_q;
      seq_apply_lane <= pend_time_q[HCE_LANE_BITS-1:0];
    end
  end

  assign seq_ev_late   = late_q;
  assign seq_ev_commit = seq_apply;

endmodule
