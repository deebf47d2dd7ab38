// ============================================================================
// hce_seq_play.v  Playback state, bank ownership and group completion
// ============================================================================

module hce_seq_play #(
    parameter TIME_WIDTH = 64
) (
    clk,
    rst_n,
    start_cmd,
    arm_cmd,
    stop_cmd,
    bank_arm_cmd,
    bank_arm_bank,
    bank_arm_count,
    command_count,
    floor_outside,
    regs_trig,
    regs_trig_time,
    slot_armed,
    slot_group,
    slot_time,
    slot_bank,
    slot_end_bank,
    slot_last,
    slot_drain,
    slot_complete,
    fetch_staged,
    fetch_overflow,
    fetch_busy,
    play_armed,
    play_running,
    owned,
    count0,
    count1,
    start_time,
    play_start,
    fetch_run,
    fetch_kill,
    transfer,
    transfer_drain,
    take,
    slot_mark_drain,
    slot_kill,
    play_leave,
    ev_bank_free,
    ev_play_end,
    ev_underrun,
    ev_overflow
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_time_chunk.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TW = TIME_WIDTH;
  localparam COUNT_BITS = 8;
  localparam [HCE_CHUNK-1:0] LEAD = HCE_COMMIT_LEAD;
  localparam FIRST_BITS = 4;
  localparam FIRST_CLOCKS = HCE_COMMIT_LEAD / 4 - 2;
  localparam [FIRST_BITS-1:0] FIRST_DUE = FIRST_CLOCKS[FIRST_BITS-1:0];
  localparam FLOOR_CLOCKS = 4;

  // ---------------------------------------------------------------------------
  // Playback states
  // ---------------------------------------------------------------------------
  localparam [1:0] PLAY_IDLE = 2'd0;
  localparam [1:0] PLAY_ARMED = 2'd1;
  localparam [1:0] PLAY_RUNNING = 2'd2;
  localparam [1:0] PLAY_STOPPING = 2'd3;

  // Elaboration fails when the time does not split into whole chunks or a
  // bound does not fit in one
  generate
    if (TIME_WIDTH % HCE_CHUNK != 0 || HCE_COMMIT_LEAD >= (1 << HCE_CHUNK)) begin : gen_chunk_mismatch
      hce_seq_time_chunk_mismatch u_chunk_mismatch ();
    end
  endgenerate

  input wire clk;
  input wire rst_n;
  input wire start_cmd;
  input wire arm_cmd;
  input wire stop_cmd;
  input wire bank_arm_cmd;
  input wire bank_arm_bank;
  input wire [COUNT_BITS-1:0] bank_arm_count;
  input wire [TW-1:0] command_count;
  input wire floor_outside;
  input wire regs_trig;
  input wire [TW-1:0] regs_trig_time;
  input wire slot_armed;
  input wire slot_group;
  input wire [TW-1:0] slot_time;
  input wire slot_bank;
  input wire slot_end_bank;
  input wire slot_last;
  input wire slot_drain;
  input wire slot_complete;
  input wire fetch_staged;
  input wire fetch_overflow;
  input wire fetch_busy;
  output wire play_armed;
  output wire play_running;
  output wire [1:0] owned;
  output wire [COUNT_BITS-1:0] count0;
  output wire [COUNT_BITS-1:0] count1;
  output wire [TW-1:0] start_time;
  output wire play_start;
  output wire fetch_run;
  output wire fetch_kill;
  output wire transfer;
  output wire transfer_drain;
  output wire take;
  output wire slot_mark_drain;
  output wire slot_kill;
  output wire play_leave;
  output reg [1:0] ev_bank_free;
  output reg ev_play_end;
  output reg ev_underrun;
  output reg ev_overflow;

  reg [1:0] state_q;
  reg [1:0] owned_q;
  reg [COUNT_BITS-1:0] count_q[0:1];
  reg [TW-1:0] arm_time_q[0:1];
  reg [TW-1:0] start_q;
  reg [TW-1:0] stop_count_q;

  wire running = (state_q == PLAY_RUNNING);
  wire stopping = (state_q == PLAY_STOPPING);
  wire trigger_start = (state_q == PLAY_ARMED) & regs_trig & ~stop_cmd;

  // ---------------------------------------------------------------------------
  // Next bank armed in time
  // ---------------------------------------------------------------------------
  // The bank after the slot's bank goes on only if its arming write was
  // accepted at a clock k with 4k + COMMIT_LEAD at most the completion
  // sample. The compare runs every clock and counts only once its operands
  // have been still for two clocks.
  wire other_bank = ~slot_bank;
  wire [TW-1:0] other_arm_time = arm_time_q[other_bank];

  reg [HCE_CHUNKED_WIDTH-1:0] arm_diff_s1;
  reg arm_in_time_s2;
  reg [1:0] arm_age_q;

  always @(posedge clk) begin
    arm_diff_s1    <= chunk_diff(slot_time, other_arm_time);
    arm_in_time_s2 <= at_least(arm_diff_s1, LEAD);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_age_q <= 2'd0;
    end else if (transfer || bank_arm_cmd) begin
      arm_age_q <= 2'd0;
    end else if (arm_age_q != 2'd3) begin
      arm_age_q <= arm_age_q + 2'd1;
    end
  end

  wire next_bank_ready = owned_q[other_bank] & arm_in_time_s2 & arm_age_q[1];

  // ---------------------------------------------------------------------------
  // Group completion
  // ---------------------------------------------------------------------------
  // A stop decided in the completion clock comes first, because the stop
  // was accepted before the completion's output clock.
  wire group_complete = slot_complete & slot_group & ~slot_drain & running & ~stop_cmd;
  wire scenario_end = group_complete & slot_last;
  wire bank_end = group_complete & slot_end_bank;
  wire underrun = bank_end & ~slot_last & ~next_bank_ready;

  // ---------------------------------------------------------------------------
  // Group of more than GROUP_MAX records
  // ---------------------------------------------------------------------------
  // It ends playback with the completion of the group before it, or, as the
  // first group, in the output clock floor(S0 / 4) + 16. The fetch has found
  // it long before either clock. A group found only after the completion
  // ends playback at once.
  reg first_q;
  reg [FIRST_BITS-1:0] first_age_q;

  wire overflow_ready = running & fetch_staged & fetch_overflow & ~stop_cmd;
  wire overflow_stop = overflow_ready & ((group_complete & ~scenario_end & ~underrun) |
      (~slot_armed & (~first_q | (first_age_q == FIRST_DUE))));

  // ---------------------------------------------------------------------------
  // Transfer of the staged group into the pending slot
  // ---------------------------------------------------------------------------
  wire slot_free = ~slot_armed;

  assign transfer = (running | stopping) & fetch_staged & ~fetch_overflow & slot_free & ~stop_cmd;
  assign transfer_drain = stopping;
  assign take = transfer | overflow_stop | (stopping & fetch_staged & (fetch_overflow | slot_armed));

  // ---------------------------------------------------------------------------
  // Stop
  // ---------------------------------------------------------------------------
  // A group already in the slot is judged against the lead below. The group
  // being fetched is dropped at once when the slot holds a group or when
  // the completion floor lies outside the lead, because then it cannot be
  // inside it. Otherwise its fetch finishes and it is judged in the slot.
  //
  // A stop decided in the FLOOR_CLOCKS clocks after a start compares the
  // floor of the previous playback, so it drops the first group at once.
  // That group completes no earlier than S0 + S_MIN, outside the stop's lead,
  // and its fetch could outlast the hold. The window is one flop, so the stop
  // decision gains a single register input.
  reg [FLOOR_CLOCKS-1:1] start_recent_q;
  reg floor_stale_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_recent_q <= {(FLOOR_CLOCKS - 1) {1'b0}};
      floor_stale_q  <= 1'b0;
    end else begin
      start_recent_q <= {start_recent_q[FLOOR_CLOCKS-2:1], play_start};
      floor_stale_q  <= play_start | (|start_recent_q);
    end
  end

  wire stop_abort = ~running | slot_armed | floor_outside | floor_stale_q | ~fetch_busy;
  wire stop_drain = running & ~stop_abort;
  wire drain_done = stopping & ~fetch_busy;

  assign fetch_kill = (stop_cmd & stop_abort) | scenario_end | underrun | overflow_stop | drain_done;
  assign play_leave = (state_q != PLAY_IDLE) & fetch_kill;
  assign fetch_run = running | start_cmd | trigger_start;
  assign play_start = start_cmd | trigger_start;
  assign slot_mark_drain = stop_cmd & running & slot_armed & slot_group;

  reg [HCE_CHUNKED_WIDTH-1:0] judge_diff_s1;
  reg judge_outside_s2;
  reg [1:0] judge_age_q;

  always @(posedge clk) begin
    judge_diff_s1    <= chunk_diff(slot_time, stop_count_q);
    judge_outside_s2 <= at_least(judge_diff_s1, LEAD);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_age_q <= 2'd0;
    end else if (slot_mark_drain || transfer) begin
      judge_age_q <= 2'd0;
    end else if (judge_age_q != 2'd3) begin
      judge_age_q <= judge_age_q + 2'd1;
    end
  end

  assign slot_kill = slot_armed & slot_group & slot_drain & judge_outside_s2 & judge_age_q[1];

  // ---------------------------------------------------------------------------
  // State, banks and start time
  // ---------------------------------------------------------------------------
  wire auto_end = scenario_end | underrun | overflow_stop;
  wire [1:0] bank_done = {2{auto_end}} | ({2{group_complete & (slot_end_bank | slot_last)}} &
                                          {slot_bank, ~slot_bank});
  wire [1:0] bank_return = {2{stop_cmd}} | bank_done;
  wire [1:0] bank_arm = {bank_arm_cmd & bank_arm_bank, bank_arm_cmd & ~bank_arm_bank};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= PLAY_IDLE;
      owned_q      <= 2'b00;
      start_q      <= {TW{1'b0}};
      stop_count_q <= {TW{1'b0}};
      ev_bank_free <= 2'b00;
      ev_play_end  <= 1'b0;
      ev_underrun  <= 1'b0;
      ev_overflow  <= 1'b0;
    end else begin
      ev_bank_free <= owned_q & bank_done & ~{2{stop_cmd}};
      ev_play_end  <= scenario_end;
      ev_underrun  <= underrun;
      ev_overflow  <= overflow_stop;
      owned_q      <= (owned_q & ~bank_return) | bank_arm;

      if (stop_cmd) begin
        state_q      <= stop_drain ? PLAY_STOPPING : PLAY_IDLE;
        stop_count_q <= command_count;
      end else if (scenario_end || underrun || overflow_stop || drain_done) begin
        state_q <= PLAY_IDLE;
      end else if (start_cmd) begin
        state_q <= PLAY_RUNNING;
        start_q <= command_count;
      end else if (arm_cmd) begin
        state_q <= PLAY_ARMED;
      end else if (trigger_start) begin
        state_q <= PLAY_RUNNING;
        start_q <= regs_trig_time;
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[bank]    <= {COUNT_BITS{1'b0}};
          arm_time_q[bank] <= {TW{1'b0}};
        end else if (bank_arm[bank]) begin
          count_q[bank]    <= bank_arm_count;
          arm_time_q[bank] <= command_count;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q     <= 1'b0;
      first_age_q <= {FIRST_BITS{1'b0}};
    end else begin
      if (play_start) begin
        first_q     <= 1'b1;
        first_age_q <= {FIRST_BITS{1'b0}};
      end else if (transfer || fetch_kill) begin
        first_q <= 1'b0;
      end else if (first_age_q != FIRST_DUE) begin
        first_age_q <= first_age_q + 1'b1;
      end
    end
  end

  assign play_armed   = (state_q == PLAY_ARMED);
  assign play_running = running;
  assign owned        = owned_q;
  assign count0       = count_q[0];
  assign count1       = count_q[1];
  assign start_time   = start_q;

endmodule
