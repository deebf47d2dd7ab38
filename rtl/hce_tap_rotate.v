// ============================================================================
// hce_tap_rotate.v  Sine, cosine and complex coefficient of one lane
// ============================================================================

module hce_tap_rotate (
    clk,
    phase_s25,
    poffset_s25,
    gain_i_s29,
    gain_q_s29,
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
  localparam TW = HCE_TRIG_WIDTH;
  localparam GW = HCE_GAIN_WIDTH;
  localparam CW = HCE_COEF_WIDTH;
  localparam PRODUCT_WIDTH = GW + TW;
  localparam SUM_WIDTH = PRODUCT_WIDTH + 1;
  localparam COEF_SHIFT = 16;
  localparam [ANGLE_WIDTH-1:0] ANGLE_ROUND = 1 << (ROUND_SHIFT - 1);

  input wire clk;
  input wire [ANGLE_WIDTH-1:0] phase_s25;
  input wire [ANGLE_WIDTH-1:0] poffset_s25;
  input wire [GW-1:0] gain_i_s29;
  input wire [GW-1:0] gain_q_s29;
  input wire enable_s30;
  output reg [2*CW-1:0] coef_s31;

  // ==========================================================================
  // Angle rounded to 12 bits, registered at E(m + 26)
  // ==========================================================================
  reg [AB-1:0] angle_s26;

  wire [ANGLE_WIDTH-1:0] angle_sum = phase_s25 + poffset_s25 + ANGLE_ROUND;
  wire unused_angle_fraction = &{1'b0, angle_sum[ROUND_SHIFT-1:0]};

  always @(posedge clk) begin
    angle_s26 <= angle_sum[ANGLE_WIDTH-1:ROUND_SHIFT];
  end

  // ==========================================================================
  // Quadrant and folded index, registered at E(m + 27)
  // ==========================================================================
  // Indices past the octant are folded to 1024 - i, so each table only
  // covers 0 to 512, and s and c swap places.
  reg  [            1:0] quadrant_s27;
  reg                    fold_s27;
  reg  [INDEX_WIDTH-1:0] index_s27;

  wire [INDEX_WIDTH-1:0] index = angle_s26[INDEX_WIDTH-1:0];
  wire                   fold = index[INDEX_WIDTH-1];
  wire [INDEX_WIDTH-1:0] mirror = -index;

  always @(posedge clk) begin
    quadrant_s27 <= angle_s26[AB-1:INDEX_WIDTH];
    fold_s27     <= fold;
    index_s27    <= fold ? mirror : index;
  end

  // ==========================================================================
  // Table values, registered at E(m + 28)
  // ==========================================================================
  wire [VW-1:0] lower;
  wire [VW-1:0] upper;
  reg  [VW-1:0] lower_s28;
  reg  [VW-1:0] upper_s28;
  reg  [   1:0] quadrant_s28;
  reg           fold_s28;

  hce_tap_trig u_trig (
      .index(index_s27),
      .lower(lower),
      .upper(upper)
  );

  always @(posedge clk) begin
    lower_s28    <= lower;
    upper_s28    <= upper;
    quadrant_s28 <= quadrant_s27;
    fold_s28     <= fold_s27;
  end

  // ==========================================================================
  // Cosine and sine magnitudes and signs, registered at E(m + 29)
  // ==========================================================================
  // The products below take the unsigned magnitudes, and the quadrant signs
  // are applied in the rounding stage, which has time to spare.
  reg  [VW-1:0] cos_mag_s29;
  reg  [VW-1:0] sin_mag_s29;
  reg           cos_neg_s29;
  reg           sin_neg_s29;

  wire          swap = quadrant_s28[0] ^ fold_s28;

  always @(posedge clk) begin
    cos_mag_s29 <= swap ? lower_s28 : upper_s28;
    sin_mag_s29 <= swap ? upper_s28 : lower_s28;
    cos_neg_s29 <= quadrant_s28[1] ^ quadrant_s28[0];
    sin_neg_s29 <= quadrant_s28[1];
  end

  // ==========================================================================
  // Products, registered at E(m + 30)
  // ==========================================================================
  wire signed [           GW-1:0] gain_i = gain_i_s29;
  wire signed [           GW-1:0] gain_q = gain_q_s29;
  wire signed [             VW:0] cosine = {1'b0, cos_mag_s29};
  wire signed [             VW:0] sine = {1'b0, sin_mag_s29};

  reg signed  [PRODUCT_WIDTH-1:0] ic_s30;
  reg signed  [PRODUCT_WIDTH-1:0] qs_s30;
  reg signed  [PRODUCT_WIDTH-1:0] is_s30;
  reg signed  [PRODUCT_WIDTH-1:0] qc_s30;
  reg                             cos_neg_s30;
  reg                             sin_neg_s30;

  always @(posedge clk) begin
    ic_s30      <= gain_i * cosine;
    qs_s30      <= gain_q * sine;
    is_s30      <= gain_i * sine;
    qc_s30      <= gain_q * cosine;
    cos_neg_s30 <= cos_neg_s29;
    sin_neg_s30 <= sin_neg_s29;
  end

  // ==========================================================================
  // Rounded coefficient, registered at E(m + 31)
  // ==========================================================================
  localparam signed [SUM_WIDTH-1:0] HALF_LSB = 1 << (COEF_SHIFT - 1);

  wire signed [PRODUCT_WIDTH-1:0] term_ic = cos_neg_s30 ? -ic_s30 : ic_s30;
  wire signed [PRODUCT_WIDTH-1:0] term_qs = sin_neg_s30 ? -qs_s30 : qs_s30;
  wire signed [PRODUCT_WIDTH-1:0] term_is = sin_neg_s30 ? -is_s30 : is_s30;
  wire signed [PRODUCT_WIDTH-1:0] term_qc = cos_neg_s30 ? -qc_s30 : qc_s30;
  wire signed [SUM_WIDTH-1:0] sum_i = term_ic - term_qs + HALF_LSB;
  wire signed [SUM_WIDTH-1:0] sum_q = term_is + term_qc + HALF_LSB;

  // The rounded value always fits 18 bits, so the top sum bit is a copy
  wire unused_sum_bits = &{1'b0, sum_i[SUM_WIDTH-1], sum_i[COEF_SHIFT-1:0],
                                 sum_q[SUM_WIDTH-1], sum_q[COEF_SHIFT-1:0]};

  always @(posedge clk) begin
    coef_s31 <= enable_s30 ? {sum_q[COEF_SHIFT+:CW], sum_i[COEF_SHIFT+:CW]} : {(2 * CW) {1'b0}};
  end

endmodule
