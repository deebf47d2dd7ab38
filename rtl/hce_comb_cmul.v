// ============================================================================
// hce_comb_cmul.v  Complex product of one tap and lane
// ============================================================================

module hce_comb_cmul (
    clk,
    coef,
    sample,
    low_i,
    high_i,
    low_q,
    high_q
);

  `include "hce_params.vh"

  localparam PRODUCT_WIDTH = HCE_COEF_WIDTH + HCE_INTERP_WIDTH;
  localparam LOW_WIDTH = HCE_INTERP_WIDTH / 2;
  localparam HIGH_WIDTH = HCE_INTERP_WIDTH - LOW_WIDTH;
  localparam LOW_PART = HCE_COEF_WIDTH + LOW_WIDTH;
  localparam HIGH_PART = PRODUCT_WIDTH - LOW_WIDTH;

  input wire clk;
  input wire [2*HCE_COEF_WIDTH-1:0] coef;
  input wire [2*HCE_INTERP_WIDTH-1:0] sample;
  output reg signed [LOW_PART:0] low_i;
  output reg signed [HIGH_PART:0] high_i;
  output reg signed [LOW_PART:0] low_q;
  output reg signed [HIGH_PART:0] high_q;

  // ---------------------------------------------------------------------------
  // Stage 1: operands
  // ---------------------------------------------------------------------------
  // The operands are registered again at the unit border, because the
  // registers that drive them sit in other units and each operand feeds four
  // partial products.
  reg signed [  HCE_COEF_WIDTH-1:0] coef_i_s1;
  reg signed [  HCE_COEF_WIDTH-1:0] coef_q_s1;
  reg signed [HCE_INTERP_WIDTH-1:0] sample_i_s1;
  reg signed [HCE_INTERP_WIDTH-1:0] sample_q_s1;

  always @(posedge clk) begin
    coef_i_s1   <= coef[HCE_COEF_WIDTH-1:0];
    coef_q_s1   <= coef[2*HCE_COEF_WIDTH-1:HCE_COEF_WIDTH];
    sample_i_s1 <= sample[HCE_INTERP_WIDTH-1:0];
    sample_q_s1 <= sample[2*HCE_INTERP_WIDTH-1:HCE_INTERP_WIDTH];
  end

  // ---------------------------------------------------------------------------
  // Stage 2: partial products
  // ---------------------------------------------------------------------------
  // Each 18 x 18 product is taken as two 18 x 9 parts, split at sample bit 9.
  // The low part takes the sample field as unsigned.
  wire signed [LOW_WIDTH:0] sample_i_low = {1'b0, sample_i_s1[LOW_WIDTH-1:0]};
  wire signed [LOW_WIDTH:0] sample_q_low = {1'b0, sample_q_s1[LOW_WIDTH-1:0]};
  wire signed [HIGH_WIDTH-1:0] sample_i_high = sample_i_s1[HCE_INTERP_WIDTH-1:LOW_WIDTH];
  wire signed [HIGH_WIDTH-1:0] sample_q_high = sample_q_s1[HCE_INTERP_WIDTH-1:LOW_WIDTH];

  reg signed [LOW_PART-1:0] part_ii_low_s2;
  reg signed [LOW_PART-1:0] part_qq_low_s2;
  reg signed [LOW_PART-1:0] part_iq_low_s2;
  reg signed [LOW_PART-1:0] part_qi_low_s2;
  reg signed [HIGH_PART-1:0] part_ii_high_s2;
  reg signed [HIGH_PART-1:0] part_qq_high_s2;
  reg signed [HIGH_PART-1:0] part_iq_high_s2;
  reg signed [HIGH_PART-1:0] part_qi_high_s2;

  always @(posedge clk) begin
    part_ii_low_s2  <= coef_i_s1 * sample_i_low;
    part_qq_low_s2  <= coef_q_s1 * sample_q_low;
    part_iq_low_s2  <= coef_i_s1 * sample_q_low;
    part_qi_low_s2  <= coef_q_s1 * sample_i_low;
    part_ii_high_s2 <= coef_i_s1 * sample_i_high;
    part_qq_high_s2 <= coef_q_s1 * sample_q_high;
    part_iq_high_s2 <= coef_i_s1 * sample_q_high;
    part_qi_high_s2 <= coef_q_s1 * sample_i_high;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: real and imaginary parts, low and high fields apart
  // ---------------------------------------------------------------------------
  // The low and high fields are summed apart and joined in the tree, which
  // takes the high field 9 bits up. This keeps the carry chain here at 28
  // bits instead of 37.
  wire signed [LOW_PART:0] ii_low = {part_ii_low_s2[LOW_PART-1], part_ii_low_s2};
  wire signed [LOW_PART:0] qq_low = {part_qq_low_s2[LOW_PART-1], part_qq_low_s2};
  wire signed [LOW_PART:0] iq_low = {part_iq_low_s2[LOW_PART-1], part_iq_low_s2};
  wire signed [LOW_PART:0] qi_low = {part_qi_low_s2[LOW_PART-1], part_qi_low_s2};
  wire signed [HIGH_PART:0] ii_high = {part_ii_high_s2[HIGH_PART-1], part_ii_high_s2};
  wire signed [HIGH_PART:0] qq_high = {part_qq_high_s2[HIGH_PART-1], part_qq_high_s2};
  wire signed [HIGH_PART:0] iq_high = {part_iq_high_s2[HIGH_PART-1], part_iq_high_s2};
  wire signed [HIGH_PART:0] qi_high = {part_qi_high_s2[HIGH_PART-1], part_qi_high_s2};

  always @(posedge clk) begin
    low_i  <= ii_low - qq_low;
    high_i <= ii_high - qq_high;
    low_q  <= iq_low + qi_low;
    high_q <= iq_high + qi_high;
  end

endmodule
