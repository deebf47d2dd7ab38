// ============================================================================
// hce_seq_fetch.v  Scenario group fetch and lateness
// ============================================================================

module hce_seq_fetch #(
    parameter TAPS         = 12,
    parameter GROUP_MAX    = 12,
    parameter BANK_RECORDS = 128,
    parameter TIME_WIDTH   = 64
) (
    clk,
    rst_n,
    play_start,
    start_time,
    fetch_run,
    fetch_kill,
    owned,
    count0,
    count1,
    shadow_last,
    shadow_change,
    fetch_req,
    fetch_bank,
    fetch_record,
    fetch_grant,
    fetch_data,
    record_write,
    record_tap,
    record_data,
    take,
    staged,
    group_mask,
    group_time,
    group_late,
    group_end_bank,
    group_last,
    group_bank,
    group_overflow,
    busy,
    floor_time
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_record.vh"
  `include "hce_time_chunk.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DW = 32;
  localparam RW = HCE_REC_WIDTH;
  localparam TW = TIME_WIDTH;
  localparam HW = TIME_WIDTH / 2;
  localparam RECORD_BITS = $clog2(BANK_RECORDS);
  localparam COUNT_BITS = 8;
  localparam EXTENT_BITS = $clog2(GROUP_MAX);
  localparam [TW-1:0] SPACING = HCE_S_MIN;
  localparam TIME_STAGES = 7;

  input wire clk;
  input wire rst_n;
  input wire play_start;
  input wire [TW-1:0] start_time;
  input wire fetch_run;
  input wire fetch_kill;
  input wire [1:0] owned;
  input wire [COUNT_BITS-1:0] count0;
  input wire [COUNT_BITS-1:0] count1;
  input wire [2*BANK_RECORDS-1:0] shadow_last;
  input wire [1:0] shadow_change;
  output wire fetch_req;
  output wire fetch_bank;
  output wire [RECORD_BITS-1:0] fetch_record;
  input wire fetch_grant;
  input wire [RW-1:0] fetch_data;
  output wire record_write;
  output wire [HCE_TAP_BITS-1:0] record_tap;
  output wire [RW-1:0] record_data;
  input wire take;
  output wire staged;
  output wire [TAPS-1:0] group_mask;
  output wire [TW-1:0] group_time;
  output wire group_late;
  output wire group_end_bank;
  output wire group_last;
  output wire group_bank;
  output wire group_overflow;
  output wire busy;
  output wire [TW-1:0] floor_time;

  // Elaboration fails when the time does not split into whole chunks
  generate
    if (TIME_WIDTH % HCE_CHUNK != 0) begin : gen_chunk_mismatch
      hce_seq_time_chunk_mismatch u_chunk_mismatch ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Group extent from the LAST_GROUP shadow
  // ---------------------------------------------------------------------------
  // The window holds the shadow bits of the next GROUP_MAX records. Its first
  // set bit is the last record of the group, and an empty window is a group
  // that is too long. The result is used only after two quiet clocks, so it
  // always belongs to the current pointer and shadow.
  reg bank_q;
  reg [RECORD_BITS-1:0] pointer_q;

  wire [BANK_RECORDS-1:0] bank_shadow = shadow_last[bank_q*BANK_RECORDS+:BANK_RECORDS];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANK_RECORDS-1:0] window_full = bank_shadow >> pointer_q;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [GROUP_MAX-1:0] window_s1;
  reg [EXTENT_BITS-1:0] extent_s2;
  reg overflow_s2;
  reg [1:0] extent_age_q;

  reg [EXTENT_BITS-1:0] first_set;
  integer bit_index;
  always @(*) begin
    first_set = {EXTENT_BITS{1'b0}};
    for (bit_index = GROUP_MAX - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (window_s1[bit_index]) begin
        first_set = bit_index[EXTENT_BITS-1:0];
      end
    end
  end

  always @(posedge clk) begin
    window_s1   <= window_full[GROUP_MAX-1:0];
    extent_s2   <= first_set;
    overflow_s2 <= ~|window_s1;
  end

  // ---------------------------------------------------------------------------
  // Group start
  // ---------------------------------------------------------------------------
  reg active_q;
  reg reading_q;
  reg first_read_q;
  reg scenario_end_q;
  reg [RECORD_BITS-1:0] read_index_q;
  reg [RECORD_BITS-1:0] first_index_q;
  reg end_bank_q;
  reg group_bank_q;
  reg overflow_q;
  reg staged_q;

  // Record capture, declared here for the LAST_SCENARIO flag below
  reg data_valid_q;
  reg data_first_q;
  reg data_final_q;
  reg record_valid_q;
  reg record_first_q;
  reg record_final_q;
  reg [RW-1:0] record_q;
  reg [TAPS-1:0] mask_q;
  reg written_q;

  wire [HCE_TAP_BITS-1:0] tap = record_q[HCE_C_TAP_MSB:HCE_C_TAP_LSB];
  wire tap_named = (tap < TAPS);
  wire [TAPS-1:0] tap_bit = tap_named ? ({{(TAPS - 1) {1'b0}}, 1'b1} << tap) : {TAPS{1'b0}};
  wire time_capture = record_valid_q & record_first_q;

  wire [COUNT_BITS-1:0] bank_count = bank_q ? count1 : count0;
  wire [RECORD_BITS:0] last_index = {1'b0, pointer_q} + {{(RECORD_BITS + 1 - EXTENT_BITS) {1'b0}}, extent_s2};
  wire [COUNT_BITS:0] count_last = {1'b0, bank_count} - 1'b1;
  wire last_in_bank = ({{(COUNT_BITS - RECORD_BITS) {1'b0}}, last_index} == count_last);
  wire extent_ready = (extent_age_q == 2'd2);
  wire group_start = fetch_run & ~fetch_kill & ~active_q & ~scenario_end_q & owned[bank_q] &
      extent_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q       <= 1'b0;
      pointer_q    <= {RECORD_BITS{1'b0}};
      extent_age_q <= 2'd0;
    end else begin
      if (fetch_kill) begin
        bank_q    <= 1'b0;
        pointer_q <= {RECORD_BITS{1'b0}};
      end else if (group_start && !overflow_s2) begin
        if (last_in_bank) begin
          bank_q    <= ~bank_q;
          pointer_q <= {RECORD_BITS{1'b0}};
        end else begin
          pointer_q <= last_index[RECORD_BITS-1:0] + 1'b1;
        end
      end

      if ((fetch_kill && (bank_q || pointer_q != {RECORD_BITS{1'b0}})) || group_start ||
          shadow_change[bank_q]) begin
        extent_age_q <= 2'd0;
      end else if (!extent_ready) begin
        extent_age_q <= extent_age_q + 2'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reads, last record of the group first
  // ---------------------------------------------------------------------------
  // Reading backwards gives the group time with the first read, so the
  // lateness pipeline runs while the other records arrive. A record then
  // enters staging only if no later record of the group has named its tap.
  wire read_done = reading_q & fetch_grant & (read_index_q == first_index_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      reading_q      <= 1'b0;
      first_read_q   <= 1'b0;
      scenario_end_q <= 1'b0;
      read_index_q   <= {RECORD_BITS{1'b0}};
      first_index_q  <= {RECORD_BITS{1'b0}};
      end_bank_q     <= 1'b0;
      group_bank_q   <= 1'b0;
      overflow_q     <= 1'b0;
    end else if (fetch_kill) begin
      active_q       <= 1'b0;
      reading_q      <= 1'b0;
      first_read_q   <= 1'b0;
      scenario_end_q <= 1'b0;
      overflow_q     <= 1'b0;
    end else begin
      if (group_start) begin
        active_q      <= 1'b1;
        reading_q     <= ~overflow_s2;
        first_read_q  <= ~overflow_s2;
        read_index_q  <= last_index[RECORD_BITS-1:0];
        first_index_q <= pointer_q;
        end_bank_q    <= last_in_bank;
        group_bank_q  <= bank_q;
        overflow_q    <= overflow_s2;
      end else if (take) begin
        active_q   <= 1'b0;
        overflow_q <= 1'b0;
      end

      if (reading_q && fetch_grant) begin
        first_read_q <= 1'b0;
        if (read_done) begin
          reading_q <= 1'b0;
        end else begin
          read_index_q <= read_index_q - 1'b1;
        end
      end

      if (time_capture && record_q[HCE_C_LAST_SCENARIO]) begin
        scenario_end_q <= 1'b1;
      end
    end
  end

  assign fetch_req    = reading_q;
  assign fetch_bank   = group_bank_q;
  assign fetch_record = read_index_q;

  // ---------------------------------------------------------------------------
  // Record capture and staging write
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q   <= 1'b0;
      data_first_q   <= 1'b0;
      data_final_q   <= 1'b0;
      record_valid_q <= 1'b0;
      record_first_q <= 1'b0;
      record_final_q <= 1'b0;
      mask_q         <= {TAPS{1'b0}};
      written_q      <= 1'b0;
    end else if (fetch_kill) begin
      data_valid_q   <= 1'b0;
      record_valid_q <= 1'b0;
      mask_q         <= {TAPS{1'b0}};
      written_q      <= 1'b0;
    end else begin
      data_valid_q   <= reading_q & fetch_grant;
      data_first_q   <= first_read_q;
      data_final_q   <= read_done;
      record_valid_q <= data_valid_q;
      record_first_q <= data_first_q;
      record_final_q <= data_final_q;
      if (group_start || take) begin
        mask_q    <= {TAPS{1'b0}};
        written_q <= 1'b0;
      end else if (record_valid_q) begin
        mask_q    <= mask_q | tap_bit;
        written_q <= record_final_q;
      end
    end
  end

  always @(posedge clk) begin
    if (data_valid_q) begin
      record_q <= fetch_data;
    end
  end

  assign record_write = record_valid_q & tap_named & ~|(mask_q & tap_bit);
  assign record_tap   = tap;
  assign record_data  = record_q;

  // ---------------------------------------------------------------------------
  // Group time and lateness
  // ---------------------------------------------------------------------------
  // T = S0 + offset, late when T is below the limit, completion at T or at the
  // limit, and the limit moves to the completion plus S_MIN. Sums are formed
  // in 16-bit chunks for both carries in one stage and joined in the next,
  // compares take half the time width a stage, and time_valid_q marks the
  // stages done for the staged group.
  wire [2*DW-1:0] offset_words = {record_q[HCE_W_TIME_HI*DW+:DW], record_q[HCE_W_TIME_LO*DW+:DW]};
  wire [TW-1:0] offset = offset_words[TW-1:0];

  reg [TIME_STAGES:1] time_valid_q;
  reg [1:0] limit_init_q;
  reg [HCE_CHUNK_SUMS_WIDTH-1:0] sum_s1;
  reg [TW-1:0] time_s2;
  reg [HW:0] diff_lo_s3;
  reg late_s4;
  reg [TW-1:0] done_s5;
  reg [HCE_CHUNK_SUMS_WIDTH-1:0] limit_sum_q;
  reg [TW-1:0] limit_q;
  reg last_scenario_q;

  wire [TIME_STAGES:1] stage_step = {time_valid_q[TIME_STAGES-1:1], time_capture} & ~time_valid_q;
  wire [HW:0] diff_hi = {1'b0, time_s2[TW-1:HW]} - {1'b0, limit_q[TW-1:HW]} -
      {{HW{1'b0}}, diff_lo_s3[HW]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_valid_q    <= {TIME_STAGES{1'b0}};
      limit_init_q    <= 2'b00;
      limit_q         <= {TW{1'b0}};
      last_scenario_q <= 1'b0;
    end else begin
      if (fetch_kill || take) begin
        time_valid_q <= {TIME_STAGES{1'b0}};
      end else begin
        time_valid_q <= time_valid_q | stage_step;
      end

      if (time_capture) begin
        last_scenario_q <= record_q[HCE_C_LAST_SCENARIO];
      end

      limit_init_q <= {limit_init_q[0], play_start};
      if (limit_init_q[1] || stage_step[7]) begin
        limit_q <= chunk_join(limit_sum_q);
      end
    end
  end

  always @(posedge clk) begin
    if (stage_step[1]) begin
      sum_s1 <= chunk_sum(start_time, offset);
    end
    if (stage_step[2]) begin
      time_s2 <= chunk_join(sum_s1);
    end
    if (stage_step[3]) begin
      diff_lo_s3 <= {1'b0, time_s2[HW-1:0]} - {1'b0, limit_q[HW-1:0]};
    end
    if (stage_step[4]) begin
      late_s4 <= diff_hi[HW];
    end
    if (stage_step[5]) begin
      done_s5 <= late_s4 ? limit_q : time_s2;
    end

    // Limit sum, shared by the start and the group completion
    if (limit_init_q[0]) begin
      limit_sum_q <= chunk_sum(start_time, SPACING);
    end else if (stage_step[6]) begin
      limit_sum_q <= chunk_sum(done_s5, SPACING);
    end
  end

  // ---------------------------------------------------------------------------
  // Staged group
  // ---------------------------------------------------------------------------
  // The flag rises with the last staging write, so the group can be taken
  // in the next clock.
  wire records_done = written_q | (record_valid_q & record_final_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q <= 1'b0;
    end else if (fetch_kill || take) begin
      staged_q <= 1'b0;
    end else if (group_start && overflow_s2) begin
      staged_q <= 1'b1;
    end else if (active_q && !overflow_q && records_done && time_valid_q[TIME_STAGES]) begin
      staged_q <= 1'b1;
    end
  end

  assign staged         = staged_q;
  assign group_mask     = mask_q;
  assign group_time     = done_s5;
  assign group_late     = late_s4;
  assign group_end_bank = end_bank_q;
  assign group_last     = last_scenario_q;
  assign group_bank     = group_bank_q;
  assign group_overflow = overflow_q;
  assign busy           = active_q;
  assign floor_time     = time_valid_q[5] ? done_s5 : limit_q;

endmodule
