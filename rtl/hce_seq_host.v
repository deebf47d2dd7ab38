// ============================================================================
// hce_seq_host.v  Sequencer host port: decode, decision and read pipeline
// ============================================================================

module hce_seq_host #(
    parameter TAPS         = 12,
    parameter BANK_RECORDS = 128,
    parameter TIME_WIDTH   = 64
) (
    clk,
    rst_n,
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
    play_armed,
    play_running,
    owned,
    shadow_last,
    pend_time,
    floor_time,
    start_time,
    stage_record,
    transfer,
    commit_accept,
    commit_mask,
    commit_time,
    cancel_drop,
    stage_write,
    stage_tap,
    stage_word,
    stage_data,
    start_cmd,
    arm_cmd,
    stop_cmd,
    bank_arm_cmd,
    bank_arm_bank,
    bank_arm_count,
    command_count,
    floor_outside,
    ram_write,
    ram_write_bank,
    ram_write_record,
    ram_write_word,
    ram_write_data,
    ram_read,
    ram_read_bank,
    ram_read_record,
    ram_read_word
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_regmap.vh"
  `include "hce_record.vh"
  `include "hce_time_chunk.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = HCE_ADDR_WIDTH;
  localparam DW = HCE_DATA_WIDTH;
  localparam TW = TIME_WIDTH;
  localparam HW = TIME_WIDTH / 2;
  localparam RW = HCE_REC_WIDTH;
  localparam RECORD_BITS = $clog2(BANK_RECORDS);
  localparam COUNT_BITS = 8;
  localparam HOLD_BITS = 5;

  localparam [HCE_CHUNK-1:0] LEAD = HCE_COMMIT_LEAD;
  localparam [HCE_CHUNK-1:0] LANES = HCE_LANES;
  localparam [HCE_CHUNK-1:0] LEAD_NEXT = HCE_COMMIT_LEAD + HCE_LANES;
  localparam [HCE_CHUNK-1:0] LEAD_AFTER = HCE_COMMIT_LEAD + 2 * HCE_LANES;
  localparam [COUNT_BITS:0] COUNT_MAX = BANK_RECORDS;
  localparam [HOLD_BITS-1:0] STOP_HOLD = HCE_STOP_HOLD[HOLD_BITS-1:0];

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
  input wire host_wr_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] host_wr_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DW-1:0] host_wr_data;
  input wire host_rd_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] host_rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TW-1:0] host_count;
  output reg host_wr_err;
  output reg host_wr_late;
  output reg host_wr_busy;
  output reg host_wr_prog_err;
  output reg [1:0] host_wr_bank_free;
  output reg [DW-1:0] host_rd_data;
  output reg host_rd_err;
  input wire play_armed;
  input wire play_running;
  input wire [1:0] owned;
  input wire [2*BANK_RECORDS-1:0] shadow_last;
  input wire [TW-1:0] pend_time;
  input wire [TW-1:0] floor_time;
  input wire [TW-1:0] start_time;
  input wire [TAPS*RW-1:0] stage_record;
  input wire transfer;
  output wire commit_accept;
  output wire [TAPS-1:0] commit_mask;
  output wire [TW-1:0] commit_time;
  output wire cancel_drop;
  output wire stage_write;
  output wire [HCE_TAP_BITS-1:0] stage_tap;
  output wire [3:0] stage_word;
  output wire [DW-1:0] stage_data;
  output wire start_cmd;
  output wire arm_cmd;
  output wire stop_cmd;
  output wire bank_arm_cmd;
  output wire bank_arm_bank;
  output wire [COUNT_BITS-1:0] bank_arm_count;
  output wire [TW-1:0] command_count;
  output wire floor_outside;
  output wire ram_write;
  output wire ram_write_bank;
  output wire [RECORD_BITS-1:0] ram_write_record;
  output wire [3:0] ram_write_word;
  output wire [DW-1:0] ram_write_data;
  output wire ram_read;
  output wire ram_read_bank;
  output wire [RECORD_BITS-1:0] ram_read_record;
  output wire [3:0] ram_read_word;

  function [3:0] request_kind;
    input [AW-1:0] request_addr;
    begin
      request_kind = KIND_NONE;
      if (request_addr[AW-1]) begin
        request_kind = KIND_RAM;
      end else if (request_addr[AW-1:10] == HCE_REG_STAGE_BASE[AW-1:10] &&
                   request_addr[9:8] != 2'b11) begin
        request_kind = KIND_STAGE;
      end else if (request_addr[AW-1:4] == HCE_REG_COMMIT_LO[AW-1:4]) begin
        case (request_addr[3:2])
          2'd0:    request_kind = KIND_COMMIT_LO;
          2'd1:    request_kind = KIND_COMMIT_HI;
          2'd2:    request_kind = KIND_COMMIT_CTRL;
          default: request_kind = KIND_SEQ_STATE;
        endcase
      end else if (request_addr[AW-1:5] == HCE_REG_PLAY_CTRL[AW-1:5]) begin
        case (request_addr[4:2])
          3'd0:    request_kind = KIND_PLAY_CTRL;
          3'd1:    request_kind = KIND_BANK_ARM;
          3'd2:    request_kind = KIND_BANK_ARM;
          3'd4:    request_kind = KIND_START_LO;
          3'd5:    request_kind = KIND_START_HI;
          default: request_kind = KIND_NONE;
        endcase
      end
    end
  endfunction

  // Elaboration fails when the time does not split into whole chunks or a
  // bound does not fit in one
  generate
    if (TIME_WIDTH % HCE_CHUNK != 0 || HCE_COMMIT_LEAD + 2 * HCE_LANES >= (1 << HCE_CHUNK)) begin : gen_chunk_mismatch
      hce_seq_time_chunk_mismatch u_chunk_mismatch ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Decode and commit time registers, clock k
  // ---------------------------------------------------------------------------
  // COMMIT_LO and COMMIT_HI are written at E(k + 1), so the time compare of a
  // COMMIT_CTRL write in the next clock already sees them.
  wire [3:0] wr_kind = request_kind(host_wr_addr);
  reg [HW-1:0] commit_lo_q;
  reg [HW-1:0] commit_hi_q;

  wire [TW-1:0] commit_now = {commit_hi_q, commit_lo_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_lo_q <= {HW{1'b0}};
      commit_hi_q <= {HW{1'b0}};
    end else if (host_wr_valid) begin
      if (wr_kind == KIND_COMMIT_LO) begin
        commit_lo_q <= host_wr_data[HW-1:0];
      end
      if (wr_kind == KIND_COMMIT_HI) begin
        commit_hi_q <= host_wr_data[HW-1:0];
      end
    end
  end

  reg wp_valid_q;
  reg [3:0] wp_kind_q;
  reg [DW-1:0] wp_data_q[1:2];
  reg [AW-1:0] wp_addr_q[1:2];
  reg [TW-1:0] wp_time_q[1:2];
  reg [TW-1:0] slot_count_q[1:2];

  // Write kinds and playback requests of the decision clock, decoded a clock
  // ahead, because the decision reaches the whole staging set through its
  // clear
  reg ctrl_write_s2;
  reg stage_request_s2;
  reg start_request_s2;
  reg trigger_request_s2;
  reg stop_request_s2;
  reg bank_request_s2;
  reg ram_request_s2;
  reg read_only_write_s2;

  wire read_only_kind = (wp_kind_q == KIND_SEQ_STATE) || (wp_kind_q == KIND_START_LO) ||
      (wp_kind_q == KIND_START_HI) || (wp_kind_q == KIND_NONE);
  wire play_write = wp_valid_q && (wp_kind_q == KIND_PLAY_CTRL);
  wire play_start_bit = wp_data_q[1][HCE_PLAY_START];
  wire play_trigger_bit = wp_data_q[1][HCE_PLAY_ARM_TRIG];
  wire play_stop_bit = wp_data_q[1][HCE_PLAY_STOP];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_valid_q         <= 1'b0;
      ctrl_write_s2      <= 1'b0;
      stage_request_s2   <= 1'b0;
      start_request_s2   <= 1'b0;
      trigger_request_s2 <= 1'b0;
      stop_request_s2    <= 1'b0;
      bank_request_s2    <= 1'b0;
      ram_request_s2     <= 1'b0;
      read_only_write_s2 <= 1'b0;
    end else begin
      wp_valid_q         <= host_wr_valid;
      ctrl_write_s2      <= wp_valid_q && (wp_kind_q == KIND_COMMIT_CTRL);
      stage_request_s2   <= wp_valid_q && (wp_kind_q == KIND_STAGE);
      start_request_s2   <= play_write & ~play_stop_bit & play_start_bit;
      trigger_request_s2 <= play_write & ~play_stop_bit & ~play_start_bit & play_trigger_bit;
      stop_request_s2    <= play_write & play_stop_bit;
      bank_request_s2    <= wp_valid_q && (wp_kind_q == KIND_BANK_ARM);
      ram_request_s2     <= wp_valid_q && (wp_kind_q == KIND_RAM);
      read_only_write_s2 <= wp_valid_q && read_only_kind;
    end
  end

  always @(posedge clk) begin
    wp_kind_q       <= wr_kind;
    wp_data_q[1]    <= host_wr_data;
    wp_data_q[2]    <= wp_data_q[1];
    wp_addr_q[1]    <= host_wr_addr;
    wp_addr_q[2]    <= wp_addr_q[1];
    wp_time_q[1]    <= commit_now;
    wp_time_q[2]    <= wp_time_q[1];
    slot_count_q[1] <= host_count;
    slot_count_q[2] <= slot_count_q[1];
  end

  // ---------------------------------------------------------------------------
  // Time compares against the slot count 4k, clocks k and k + 1
  // ---------------------------------------------------------------------------
  // Each difference is formed in chunks in clock k and the chunks are joined
  // in clock k + 1. They run for every clock, so a read of clock k uses them
  // as a write of clock k would.
  reg [HCE_CHUNKED_WIDTH-1:0] commit_diff_s1;
  reg [HCE_CHUNKED_WIDTH-1:0] pend_diff_s1;
  reg [HCE_CHUNKED_WIDTH-1:0] floor_diff_s1;

  always @(posedge clk) begin
    commit_diff_s1 <= chunk_diff(commit_now, host_count);
    pend_diff_s1   <= chunk_diff(pend_time, host_count);
    floor_diff_s1  <= chunk_diff(floor_time, host_count);
  end

  reg commit_late_s2;
  reg commit_margin_next_s2;
  reg commit_margin_after_s2;
  reg pend_ahead_s2;
  reg pend_outside_s2;
  reg floor_outside_s2;

  always @(posedge clk) begin
    commit_late_s2         <= ~at_least(commit_diff_s1, LEAD);
    commit_margin_next_s2  <= at_least(commit_diff_s1, LEAD_NEXT);
    commit_margin_after_s2 <= at_least(commit_diff_s1, LEAD_AFTER);
    pend_ahead_s2          <= at_least(pend_diff_s1, LANES);
    pend_outside_s2        <= at_least(pend_diff_s1, LEAD);
    floor_outside_s2       <= at_least(floor_diff_s1, LEAD);
  end

  // ---------------------------------------------------------------------------
  // Host commit as seen in clock k + 2
  // ---------------------------------------------------------------------------
  // The compares of clock k missed a commit loaded at E(k + 1) or E(k + 2).
  // Such a commit was accepted at k - 2 or k - 1 with T >= 4j + COMMIT_LEAD,
  // so it is pending, and it lies outside the lead of clock k exactly when
  // its own compare found T - 4j >= COMMIT_LEAD + 4 (k - j) at acceptance.
  reg host_live_q;
  reg [2:1] accepted_q;
  reg margin_next_q;
  reg [2:1] margin_after_q;

  wire host_pending = host_live_q & (|accepted_q | pend_ahead_s2);
  wire host_outside = host_live_q & (accepted_q[1] ? margin_next_q :
                                     accepted_q[2] ? margin_after_q[2] : pend_outside_s2);

  // ---------------------------------------------------------------------------
  // Decision, clock k + 2
  // ---------------------------------------------------------------------------
  reg [HOLD_BITS-1:0] stop_hold_q;

  wire [DW-1:0] data = wp_data_q[2];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AW-1:0] addr = wp_addr_q[2];
  /* verilator lint_on UNUSEDSIGNAL */
  wire hold = (stop_hold_q != {HOLD_BITS{1'b0}});
  wire play_active = play_armed | play_running;

  wire cancel_write = ctrl_write_s2 & data[HCE_COMMIT_CANCEL];
  wire commit_write = ctrl_write_s2 & ~data[HCE_COMMIT_CANCEL];
  wire commit_hold = commit_write & hold;
  wire commit_playback = commit_write & ~hold & play_active;
  wire commit_busy = commit_write & ~hold & ~play_active & host_pending;
  wire commit_late = commit_write & ~hold & ~play_active & ~host_pending & commit_late_s2;

  assign commit_accept = commit_write & ~hold & ~play_active & ~host_pending & ~commit_late_s2;
  assign commit_mask   = data[TAPS-1:0];
  assign commit_time   = wp_time_q[2];
  assign cancel_drop   = cancel_write & host_outside;

  wire stage_hold = stage_request_s2 & hold;
  wire stage_refused = stage_request_s2 & ~hold & play_active;
  assign stage_write = stage_request_s2 & ~hold & ~play_active;
  assign stage_tap   = addr[9:6];
  assign stage_word  = addr[5:2];
  assign stage_data  = data;

  wire play_request = start_request_s2 | trigger_request_s2;
  wire play_hold = play_request & hold;
  wire play_refused = play_request & ~hold & (play_active | ~owned[0]);
  wire play_busy = play_request & ~hold & ~play_refused & host_pending;
  wire play_go = ~hold & ~play_active & owned[0] & ~host_pending;
  assign stop_cmd  = stop_request_s2;
  assign start_cmd = start_request_s2 & play_go;
  assign arm_cmd   = trigger_request_s2 & play_go;

  wire [COUNT_BITS-1:0] arm_count = data[COUNT_BITS-1:0];
  wire [RECORD_BITS-1:0] arm_last = arm_count[RECORD_BITS-1:0] - 1'b1;
  wire arm_shape_ok = (arm_count != {COUNT_BITS{1'b0}}) && ({1'b0, arm_count} <= COUNT_MAX) &&
      shadow_last[{addr[3], arm_last}];
  wire bank_hold = bank_request_s2 & hold;
  wire bank_refused = bank_request_s2 & ~hold & (owned[addr[3]] | ~arm_shape_ok);
  assign bank_arm_cmd   = bank_request_s2 & ~hold & ~owned[addr[3]] & arm_shape_ok;
  assign bank_arm_bank  = addr[3];
  assign bank_arm_count = arm_count;
  assign command_count  = slot_count_q[2];
  assign floor_outside  = floor_outside_s2;

  wire ram_hold = ram_request_s2 & hold;
  wire ram_refused = ram_request_s2 & ~hold & owned[addr[13]];
  assign ram_write        = ram_request_s2 & ~hold & ~owned[addr[13]];
  assign ram_write_bank   = addr[13];
  assign ram_write_record = addr[6+:RECORD_BITS];
  assign ram_write_word   = addr[5:2];
  assign ram_write_data   = data;

  wire any_hold = commit_hold | stage_hold | play_hold | bank_hold | ram_hold;
  wire any_prog_err = commit_playback | stage_refused | play_refused | bank_refused | ram_refused;
  wire any_busy = any_hold | commit_busy | play_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_wr_err       <= 1'b0;
      host_wr_late      <= 1'b0;
      host_wr_busy      <= 1'b0;
      host_wr_prog_err  <= 1'b0;
      host_wr_bank_free <= 2'b00;
      host_live_q       <= 1'b0;
      accepted_q        <= 2'b00;
      margin_next_q     <= 1'b0;
      margin_after_q    <= 2'b00;
      stop_hold_q       <= {HOLD_BITS{1'b0}};
    end else begin
      host_wr_err       <= any_busy | any_prog_err | commit_late | read_only_write_s2;
      host_wr_late      <= commit_late;
      host_wr_busy      <= any_busy;
      host_wr_prog_err  <= any_prog_err;
      host_wr_bank_free <= stop_cmd ? owned : 2'b00;

      if (commit_accept) begin
        host_live_q <= 1'b1;
      end else if (cancel_drop || transfer) begin
        host_live_q <= 1'b0;
      end
      accepted_q     <= {accepted_q[1], commit_accept};
      margin_next_q  <= commit_margin_next_s2;
      margin_after_q <= {margin_after_q[1], commit_margin_after_s2};

      if (stop_cmd && play_running) begin
        stop_hold_q <= STOP_HOLD;
      end else if (hold) begin
        stop_hold_q <= stop_hold_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------
  // A read of clock k comes after the write of clock k. COMMIT_LO and
  // COMMIT_HI are taken in clock k + 1, the sequencer state and start time in
  // clock k + 2 with the decision of that write applied, and the staging set
  // in clock k + 3. A scenario RAM read is handed to the RAM in clock k + 4,
  // after the last write it may follow has been stored.
  reg [4:1] rp_valid_q;
  reg [3:0] rp_kind_q[1:4];
  reg [AW-1:0] rp_addr_q[1:4];
  reg [DW-1:0] rp_data_q[2:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_valid_q <= 4'b0000;
    end else begin
      rp_valid_q <= {rp_valid_q[3:1], host_rd_valid};
    end
  end

  reg [DW-1:0] read_s1;
  always @(*) begin
    read_s1 = {DW{1'b0}};
    case (rp_kind_q[1])
      KIND_COMMIT_LO: read_s1 = commit_lo_q;
      KIND_COMMIT_HI: read_s1 = commit_hi_q;
      default:        read_s1 = {DW{1'b0}};
    endcase
  end

  wire [TW-1:0] start_seen = start_cmd ? slot_count_q[2] : start_time;
  wire [2*DW-1:0] start_words = {{(2 * DW - TW) {1'b0}}, start_seen};
  wire pending_seen = commit_accept | (host_pending & ~cancel_drop);
  wire armed_seen = ~stop_cmd & (arm_cmd | play_armed);
  wire running_seen = ~stop_cmd & (start_cmd | play_running);
  wire [1:0] owned_seen = {2{~stop_cmd}} & (owned | ({2{bank_arm_cmd}} & {addr[3], ~addr[3]}));

  reg [DW-1:0] read_s2;
  always @(*) begin
    read_s2 = rp_data_q[2];
    case (rp_kind_q[2])
      KIND_SEQ_STATE: begin
        read_s2                    = {DW{1'b0}};
        read_s2[HCE_SEQ_PENDING]   = pending_seen;
        read_s2[HCE_SEQ_ARMED]     = armed_seen;
        read_s2[HCE_SEQ_RUNNING]   = running_seen;
        read_s2[HCE_SEQ_BANK0_SEQ] = owned_seen[0];
        read_s2[HCE_SEQ_BANK1_SEQ] = owned_seen[1];
      end
      KIND_START_LO: read_s2 = start_words[DW-1:0];
      KIND_START_HI: read_s2 = start_words[2*DW-1:DW];
      default:       read_s2 = rp_data_q[2];
    endcase
  end

  // Tap numbers from TAPS up read as zero
  localparam STAGE_SLOTS = 1 << HCE_TAP_BITS;
  wire [STAGE_SLOTS*RW-1:0] stage_slots = {{((STAGE_SLOTS - TAPS) * RW) {1'b0}}, stage_record};
  wire [RW-1:0] stage_read_record = stage_slots[rp_addr_q[3][9:6]*RW+:RW];
  wire [DW-1:0] stage_read_word = stage_read_record[rp_addr_q[3][5:2]*DW+:DW];

  wire [3:0] kind_s3 = rp_kind_q[3];
  wire read_error_s3 = (kind_s3 == KIND_NONE);

  always @(posedge clk) begin
    rp_kind_q[1] <= request_kind(host_rd_addr);
    rp_kind_q[2] <= rp_kind_q[1];
    rp_kind_q[3] <= rp_kind_q[2];
    rp_kind_q[4] <= rp_kind_q[3];
    rp_addr_q[1] <= host_rd_addr;
    rp_addr_q[2] <= rp_addr_q[1];
    rp_addr_q[3] <= rp_addr_q[2];
    rp_addr_q[4] <= rp_addr_q[3];
    rp_data_q[2] <= read_s1;
    rp_data_q[3] <= read_s2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rd_data <= {DW{1'b0}};
      host_rd_err  <= 1'b0;
    end else if (rp_valid_q[3]) begin
      host_rd_data <= read_error_s3 ? {DW{1'b0}} :
          (kind_s3 == KIND_STAGE) ? stage_read_word : rp_data_q[3];
      host_rd_err <= read_error_s3;
    end
  end

  assign ram_read        = rp_valid_q[4] && (rp_kind_q[4] == KIND_RAM);
  assign ram_read_bank   = rp_addr_q[4][13];
  assign ram_read_record = rp_addr_q[4][6+:RECORD_BITS];
  assign ram_read_word   = rp_addr_q[4][5:2];

endmodule
