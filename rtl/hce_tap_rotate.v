// ============================================================================
// hce_tap_rotate.v  Sine, cosine and complex coefficient of one lane
// ============================================================================

module hce_tap_rotate (
    clk,
    phase_s25,
    poffset_s25,
    gain_i_s26,
    gain_q_s26,
    enable_s30,
    coef_s31
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ANGLE_WIDTH = HCE_POFFSET_WIDTH;
  localparam AB = HCE_TRIG_ADDR_WIDTH;
  localparam INDEX_WIDTH = AB - 2;
  localparam ROUND_SHIFT = ANGLE_WIDTH - AB;
  localparam VW = HCE_TRIG_WIDTH - 1;
  localparam GW = HCE_GAIN_WIDTH;
  localparam CW = HCE_COEF_WIDTH;
  localparam SW = GW + 1;
  localparam MW = VW + 2;
  localparam LOW_WIDTH = 9;
  localparam HIGH_WIDTH = MW - LOW_WIDTH;
  localparam PART_WIDTH = SW + 1 + HIGH_WIDTH + 1;
  localparam HALF_WIDTH = PART_WIDTH + 1;
  localparam SUM_WIDTH = HALF_WIDTH + LOW_WIDTH;
  localparam COEF_SHIFT = 16;
  localparam [ANGLE_WIDTH-1:0] ANGLE_ROUND = 1 << (ROUND_SHIFT - 1);

  input wire clk;
  input wire [ANGLE_WIDTH-1:0] phase_s25;
  input wire [ANGLE_WIDTH-1:0] poffset_s25;
  input wire [GW-1:0] gain_i_s26;
  input wire [GW-1:0] gain_q_s26;
  input wire enable_s30;
  output reg [2*CW-1:0] coef_s31;

  // ==========================================================================
  // Quadrant and folded index of the rounded angle, registered at E(m + 26)
  // ==========================================================================
  // Indices past the octant are folded to 1024 - i, so each table only
  // covers 0 to 512, and s and c swap places.
  reg  [            1:0] quadrant_s26;
  reg                    fold_s26;
  reg  [INDEX_WIDTH-1:0] index_s26;

  wire [ANGLE_WIDTH-1:0] angle_sum = phase_s25 + poffset_s25 + ANGLE_ROUND;
  wire [         AB-1:0] angle = angle_sum[ANGLE_WIDTH-1:ROUND_SHIFT];
  wire                   unused_angle_fraction = &{1'b0, angle_sum[ROUND_SHIFT-1:0]};
  wire [INDEX_WIDTH-1:0] index = angle[INDEX_WIDTH-1:0];
  wire                   fold = index[INDEX_WIDTH-1];
  wire [INDEX_WIDTH-1:0] mirror = -index;

  always @(posedge clk) begin
    quadrant_s26 <= angle[AB-1:INDEX_WIDTH];
    fold_s26     <= fold;
    index_s26    <= fold ? mirror : index;
  end

  // ==========================================================================
  // Magnitudes, signs and gain sum, registered at E(m + 27)
  // ==========================================================================
  wire [VW-1:0] lower;
  wire [VW-1:0] upper;
  reg  [VW-1:0] cos_mag_s27;
  reg  [VW-1:0] sin_mag_s27;
  reg           cos_neg_s27;
  reg           sin_neg_s27;
  reg  [GW-1:0] gain_i_s27;
  reg  [GW-1:0] gain_q_s27;
  reg  [  GW:0] gain_sum_s27;

  hce_tap_trig u_trig (
      .index(index_s26),
      .lower(lower),
      .upper(upper)
  );

  wire swap = quadrant_s26[0] ^ fold_s26;

  always @(posedge clk) begin
    cos_mag_s27  <= swap ? lower : upper;
    sin_mag_s27  <= swap ? upper : lower;
    cos_neg_s27  <= quadrant_s26[1] ^ quadrant_s26[0];
    sin_neg_s27  <= quadrant_s26[1];
    gain_i_s27   <= gain_i_s26;
    gain_q_s27   <= gain_q_s26;
    gain_sum_s27 <= {gain_i_s26[GW-1], gain_i_s26} + {gain_q_s26[GW-1], gain_q_s26};
  end

  // ==========================================================================
  // Product operands, registered at E(m + 28)
  // ==========================================================================
  // The coefficient is formed with three products, as
  //   cI = k1 - k3 and cQ = k1 + k2, where
  //   k1 = C * (gI + gQ), k2 = gI * (S - C), k3 = gQ * (S + C),
  // so every operand feeds a single product. S - C and S + C are the sum or
  // the difference of the magnitudes, and all signs go onto the gains.
  function signed [SW:0] signed_gain;
    input [GW:0] gain;
    input negate;
    reg signed [SW:0] wide;
    begin
      wide = {gain[GW], gain};
      signed_gain = negate ? -wide : wide;
    end
  endfunction

  wire [MW-1:0] mag_sum = {2'b00, sin_mag_s27} + {2'b00, cos_mag_s27};
  wire [MW-1:0] mag_diff = {2'b00, sin_mag_s27} - {2'b00, cos_mag_s27};
  wire mixed = sin_neg_s27 ^ cos_neg_s27;

  reg signed [MW-1:0] cos_mag_s28;
  reg signed [MW-1:0] minus_mag_s28;
  reg signed [MW-1:0] plus_mag_s28;
  reg signed [SW:0] sum_gain_s28;
  reg signed [SW:0] i_gain_s28;
  reg signed [SW:0] q_gain_s28;

  always @(posedge clk) begin
    cos_mag_s28   <= {2'b00, cos_mag_s27};
    minus_mag_s28 <= mixed ? mag_sum : mag_diff;
    plus_mag_s28  <= mixed ? mag_diff : mag_sum;
    sum_gain_s28  <= signed_gain(gain_sum_s27, cos_neg_s27);
    i_gain_s28    <= signed_gain({gain_i_s27[GW-1], gain_i_s27}, sin_neg_s27);
    q_gain_s28    <= signed_gain({gain_q_s27[GW-1], gain_q_s27}, sin_neg_s27);
  end

  // ==========================================================================
  // Partial products, registered at E(m + 29)
  // ==========================================================================
  // Each product is taken as two parts, split at operand bit 9.
  wire signed [LOW_WIDTH:0] k1_low = {1'b0, cos_mag_s28[LOW_WIDTH-1:0]};
  wire signed [LOW_WIDTH:0] k2_low = {1'b0, minus_mag_s28[LOW_WIDTH-1:0]};
  wire signed [LOW_WIDTH:0] k3_low = {1'b0, plus_mag_s28[LOW_WIDTH-1:0]};
  wire signed [HIGH_WIDTH-1:0] k1_high = cos_mag_s28[MW-1:LOW_WIDTH];
  wire signed [HIGH_WIDTH-1:0] k2_high = minus_mag_s28[MW-1:LOW_WIDTH];
  wire signed [HIGH_WIDTH-1:0] k3_high = plus_mag_s28[MW-1:LOW_WIDTH];

  reg signed [PART_WIDTH-1:0] k1_low_s29;
  reg signed [PART_WIDTH-1:0] k2_low_s29;
  reg signed [PART_WIDTH-1:0] k3_low_s29;
  reg signed [PART_WIDTH-1:0] k1_high_s29;
  reg signed [PART_WIDTH-1:0] k2_high_s29;
  reg signed [PART_WIDTH-1:0] k3_high_s29;

  always @(posedge clk) begin
    k1_low_s29  <= sum_gain_s28 * k1_low;
    k2_low_s29  <= i_gain_s28 * k2_low;
    k3_low_s29  <= q_gain_s28 * k3_low;
    k1_high_s29 <= sum_gain_s28 * k1_high;
    k2_high_s29 <= i_gain_s28 * k2_high;
    k3_high_s29 <= q_gain_s28 * k3_high;
  end

  // ==========================================================================
  // Real and imaginary parts by halves, registered at E(m + 30)
  // ==========================================================================
  localparam signed [HALF_WIDTH-1:0] HALF_LSB = 1 << (COEF_SHIFT - 1);

  reg signed [HALF_WIDTH-1:0] low_i_s30;
  reg signed [HALF_WIDTH-1:0] low_q_s30;
  reg signed [HALF_WIDTH-1:0] high_i_s30;
  reg signed [HALF_WIDTH-1:0] high_q_s30;

  always @(posedge clk) begin
    low_i_s30  <= k1_low_s29 - k3_low_s29 + HALF_LSB;
    low_q_s30  <= k1_low_s29 + k2_low_s29 + HALF_LSB;
    high_i_s30 <= k1_high_s29 - k3_high_s29;
    high_q_s30 <= k1_high_s29 + k2_high_s29;
  end

  // ==========================================================================
  // Rounded coefficient, registered at E(m + 31)
  // ==========================================================================
  localparam LOW_PAD = SUM_WIDTH - HALF_WIDTH;
  localparam TOP = COEF_SHIFT + CW;

  wire [SUM_WIDTH-1:0] sum_i = {high_i_s30, {LOW_WIDTH{1'b0}}}
                               + {{LOW_PAD{low_i_s30[HALF_WIDTH-1]}}, low_i_s30};
  wire [SUM_WIDTH-1:0] sum_q = {high_q_s30, {LOW_WIDTH{1'b0}}}
                               + {{LOW_PAD{low_q_s30[HALF_WIDTH-1]}}, low_q_s30};

  // The rounded value always fits 18 bits, so the bits above it are copies
  wire unused_sum_bits = &{1'b0, sum_i[SUM_WIDTH-1:TOP], sum_i[COEF_SHIFT-1:0],
                                 sum_q[SUM_WIDTH-1:TOP], sum_q[COEF_SHIFT-1:0]};

  always @(posedge clk) begin
    coef_s31 <= enable_s30 ? {sum_q[COEF_SHIFT+:CW], sum_i[COEF_SHIFT+:CW]} : {(2 * CW) {1'b0}};
  end

endmodule
