// ============================================================================
// hce_seq_stage.v  Staging tap set
// ============================================================================

module hce_seq_stage #(
    parameter TAPS = 12
) (
    clk,
    rst_n,
    clear,
    word_write,
    word_tap,
    word_index,
    word_data,
    record_write,
    record_tap,
    record_data,
    stage_record
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_record.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DW = 32;
  localparam RW = HCE_REC_WIDTH;

  // Reserved fields are not stored, so they read as zero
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

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire word_write;
  input wire [HCE_TAP_BITS-1:0] word_tap;
  input wire [3:0] word_index;
  input wire [DW-1:0] word_data;
  input wire record_write;
  input wire [HCE_TAP_BITS-1:0] record_tap;
  input wire [RW-1:0] record_data;
  output wire [TAPS*RW-1:0] stage_record;

  reg [TAPS*RW-1:0] stage_q;

  genvar tap;
  genvar word;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      for (word = 0; word < HCE_REC_WORDS; word = word + 1) begin : g_word
        localparam ENTRY = tap * HCE_REC_WORDS + word;
        localparam [DW-1:0] MASK = WORD_MASKS[word*DW+:DW];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            stage_q[ENTRY*DW+:DW] <= {DW{1'b0}};
          end else if (clear) begin
            stage_q[ENTRY*DW+:DW] <= {DW{1'b0}};
          end else if (record_write && record_tap == tap) begin
            stage_q[ENTRY*DW+:DW] <= record_data[word*DW+:DW] & MASK;
          end else if (word_write && word_tap == tap && word_index == word) begin
            stage_q[ENTRY*DW+:DW] <= word_data & MASK;
          end
        end
      end
    end
  endgenerate

  assign stage_record = stage_q;

endmodule
