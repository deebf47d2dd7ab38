// ============================================================================
// hce_tap_rotate.v  Sine, cosine and complex coefficient of one lane
// ============================================================================

module hce_tap_rotate (
    clk,
    phase_s25,
    poffset_s25,
    gain_i_s27,
    gain_q_s27,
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
  localparam LOW_WIDTH = 9;
  localparam HIGH_WIDTH = VW - LOW_WIDTH;
  localparam LOW_PART = SW + LOW_WIDTH + 1;
  localparam HIGH_PART = SW + HIGH_WIDTH + 1;
  localparam LOW_SUM = LOW_PART + 1;
  localparam HIGH_SUM = HIGH_PART + 1;
  localparam SUM_WIDTH = HIGH_SUM + LOW_WIDTH;
  localparam COEF_SHIFT = 16;
  localparam [ANGLE_WIDTH-1:0] ANGLE_ROUND = 1 << (ROUND_SHIFT - 1);

  input wire clk;
  input wire [ANGLE_WIDTH-1:0] phase_s25;
  input wire [ANGLE_WIDTH-1:0] poffset_s25;
  input wire [GW-1:0] gain_i_s27;
  input wire [GW-1:0] gain_q_s27;
  input wire enable_s30;
  output reg [2*CW-1:0] coef_s31;

  // Gain with a quadrant sign, one bit wider so that -(-1.0) fits
  function signed [SW-1:0] signed_gain;
    input [GW-1:0] gain;
    input negate;
    reg signed [SW-1:0] wide;
    begin
      wide = {gain[GW-1], gain};
      signed_gain = negate ? -wide : wide;
    end
  endfunction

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
  // Magnitudes and signed gains, registered at E(m + 28)
  // ==========================================================================
  // The table gives unsigned magnitudes. The quadrant signs go onto the
  // gains here, so that the products need no negation after them.
  wire [VW-1:0] lower;
  wire [VW-1:0] upper;
  reg [VW-1:0] ic_mag_s28;
  reg [VW-1:0] qs_mag_s28;
  reg [VW-1:0] is_mag_s28;
  reg [VW-1:0] qc_mag_s28;
  reg signed [SW-1:0] gain_ic_s28;
  reg signed [SW-1:0] gain_qs_s28;
  reg signed [SW-1:0] gain_is_s28;
  reg signed [SW-1:0] gain_qc_s28;

  hce_tap_trig u_trig (
      .index(index_s27),
      .lower(lower),
      .upper(upper)
  );

  wire swap = quadrant_s27[0] ^ fold_s27;
  wire cos_neg = quadrant_s27[1] ^ quadrant_s27[0];
  wire sin_neg = quadrant_s27[1];

  always @(posedge clk) begin
    ic_mag_s28  <= swap ? lower : upper;
    qs_mag_s28  <= swap ? upper : lower;
    is_mag_s28  <= swap ? upper : lower;
    qc_mag_s28  <= swap ? lower : upper;
    gain_ic_s28 <= signed_gain(gain_i_s27, cos_neg);
    gain_qs_s28 <= signed_gain(gain_q_s27, sin_neg);
    gain_is_s28 <= signed_gain(gain_i_s27, sin_neg);
    gain_qc_s28 <= signed_gain(gain_q_s27, cos_neg);
  end

  // ==========================================================================
  // Partial products, registered at E(m + 29)
  // ==========================================================================
  // Each product is taken as two parts, split at magnitude bit 9. Every
  // product has its own copy of its magnitude, to halve the fan-out of the
  // multiplier bits, which only holds where synthesis keeps equal registers.
  wire signed [  LOW_WIDTH:0] ic_low = {1'b0, ic_mag_s28[LOW_WIDTH-1:0]};
  wire signed [  LOW_WIDTH:0] qs_low = {1'b0, qs_mag_s28[LOW_WIDTH-1:0]};
  wire signed [  LOW_WIDTH:0] is_low = {1'b0, is_mag_s28[LOW_WIDTH-1:0]};
  wire signed [  LOW_WIDTH:0] qc_low = {1'b0, qc_mag_s28[LOW_WIDTH-1:0]};
  wire signed [ HIGH_WIDTH:0] ic_high = {1'b0, ic_mag_s28[VW-1:LOW_WIDTH]};
  wire signed [ HIGH_WIDTH:0] qs_high = {1'b0, qs_mag_s28[VW-1:LOW_WIDTH]};
  wire signed [ HIGH_WIDTH:0] is_high = {1'b0, is_mag_s28[VW-1:LOW_WIDTH]};
  wire signed [ HIGH_WIDTH:0] qc_high = {1'b0, qc_mag_s28[VW-1:LOW_WIDTH]};

  reg signed  [ LOW_PART-1:0] ic_low_s29;
  reg signed  [ LOW_PART-1:0] qs_low_s29;
  reg signed  [ LOW_PART-1:0] is_low_s29;
  reg signed  [ LOW_PART-1:0] qc_low_s29;
  reg signed  [HIGH_PART-1:0] ic_high_s29;
  reg signed  [HIGH_PART-1:0] qs_high_s29;
  reg signed  [HIGH_PART-1:0] is_high_s29;
  reg signed  [HIGH_PART-1:0] qc_high_s29;

  always @(posedge clk) begin
    ic_low_s29  <= gain_ic_s28 * ic_low;
    qs_low_s29  <= gain_qs_s28 * qs_low;
    is_low_s29  <= gain_is_s28 * is_low;
    qc_low_s29  <= gain_qc_s28 * qc_low;
    ic_high_s29 <= gain_ic_s28 * ic_high;
    qs_high_s29 <= gain_qs_s28 * qs_high;
    is_high_s29 <= gain_is_s28 * is_high;
    qc_high_s29 <= gain_qc_s28 * qc_high;
  end

  // ==========================================================================
  // Real and imaginary parts by halves, registered at E(m + 30)
  // ==========================================================================
  localparam signed [LOW_SUM-1:0] HALF_LSB = 1 << (COEF_SHIFT - 1);

  reg signed [ LOW_SUM-1:0] low_i_s30;
  reg signed [ LOW_SUM-1:0] low_q_s30;
  reg signed [HIGH_SUM-1:0] high_i_s30;
  reg signed [HIGH_SUM-1:0] high_q_s30;

  always @(posedge clk) begin
    low_i_s30  <= ic_low_s29 - qs_low_s29 + HALF_LSB;
    low_q_s30  <= is_low_s29 + qc_low_s29 + HALF_LSB;
    high_i_s30 <= ic_high_s29 - qs_high_s29;
    high_q_s30 <= is_high_s29 + qc_high_s29;
  end

  // ==========================================================================
  // Rounded coefficient, registered at E(m + 31)
  // ==========================================================================
  localparam LOW_PAD = SUM_WIDTH - LOW_SUM;
  localparam TOP = COEF_SHIFT + CW;

  wire [SUM_WIDTH-1:0] sum_i = {high_i_s30, {LOW_WIDTH{1'b0}}}
                               + {{LOW_PAD{low_i_s30[LOW_SUM-1]}}, low_i_s30};
  wire [SUM_WIDTH-1:0] sum_q = {high_q_s30, {LOW_WIDTH{1'b0}}}
                               + {{LOW_PAD{low_q_s30[LOW_SUM-1]}}, low_q_s30};

  // The rounded value always fits 18 bits, so the bits above it are copies
  wire unused_sum_bits = &{1'b0, sum_i[SUM_WIDTH-1:TOP], sum_i[COEF_SHIFT-1:0],
                                 sum_q[SUM_WIDTH-1:TOP], sum_q[COEF_SHIFT-1:0]};

  always @(posedge clk) begin
    coef_s31 <= enable_s30 ? {sum_q[COEF_SHIFT+:CW], sum_i[COEF_SHIFT+:CW]} : {(2 * CW) {1'b0}};
  end

endmodule
