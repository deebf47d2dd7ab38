// ============================================================================
// hce_comb_scale.v  Attenuation, noise add and rounding
// ============================================================================

module hce_comb_scale (
    clk,
    sum,
    att,
    noise_round,
    value
);

  `include "hce_params.vh"

  localparam SUM_WIDTH = HCE_COEF_WIDTH + HCE_INTERP_WIDTH + 4;
  localparam PART_WIDTH = 13;
  localparam HIGH_WIDTH = SUM_WIDTH - 2 * PART_WIDTH;
  localparam PART_PROD_WIDTH = PART_WIDTH + HCE_ATT_WIDTH;
  localparam HIGH_PROD_WIDTH = HIGH_WIDTH + HCE_ATT_WIDTH + 1;
  localparam SCALED_WIDTH = SUM_WIDTH + HCE_ATT_WIDTH + 1;
  localparam NOISE_ROUND_WIDTH = HCE_NOISE_WIDTH + 1;
  localparam VALUE_WIDTH = SCALED_WIDTH - HCE_OUT_SHIFT;
  localparam LOW_PAD = SCALED_WIDTH - PART_PROD_WIDTH;
  localparam MID_PAD = SCALED_WIDTH - PART_PROD_WIDTH - PART_WIDTH;
  localparam NOISE_PAD = SCALED_WIDTH - NOISE_ROUND_WIDTH - HCE_NOISE_ALIGN;

  input wire clk;
  input wire [SUM_WIDTH-1:0] sum;
  input wire [HCE_ATT_WIDTH-1:0] att;
  input wire [NOISE_ROUND_WIDTH-1:0] noise_round;
  output reg signed [VALUE_WIDTH-1:0] value;

  // ---------------------------------------------------------------------------
  // Attenuation, one copy per unit
  // ---------------------------------------------------------------------------
  // Each of the eight units keeps its own stage 7 copy of ATT. One shared
  // register would drive 16 multipliers and miss the clock.
  reg [HCE_ATT_WIDTH-1:0] att_s7;

  always @(posedge clk) begin
    att_s7 <= att;
  end

  // ---------------------------------------------------------------------------
  // Stage 8: partial products
  // ---------------------------------------------------------------------------
  // The 40 x 16 product is cut into three narrow products, which are
  // shallower than two 20-bit ones at the same area. Only the top part of
  // the sum carries the sign.
  wire signed [HIGH_WIDTH-1:0] sum_high = sum[SUM_WIDTH-1:2*PART_WIDTH];
  wire [PART_WIDTH-1:0] sum_mid = sum[2*PART_WIDTH-1:PART_WIDTH];
  wire [PART_WIDTH-1:0] sum_low = sum[PART_WIDTH-1:0];
  wire signed [HCE_ATT_WIDTH:0] att_signed = {1'b0, att_s7};

  reg signed [HIGH_PROD_WIDTH-1:0] prod_high_s8;
  reg [PART_PROD_WIDTH-1:0] prod_mid_s8;
  reg [PART_PROD_WIDTH-1:0] prod_low_s8;
  reg signed [NOISE_ROUND_WIDTH-1:0] noise_round_s8;

  always @(posedge clk) begin
    prod_high_s8   <= sum_high * att_signed;
    prod_mid_s8    <= sum_mid * att_s7;
    prod_low_s8    <= sum_low * att_s7;
    noise_round_s8 <= noise_round;
  end

  // ---------------------------------------------------------------------------
  // Stage 9: recombine
  // ---------------------------------------------------------------------------
  wire signed [SCALED_WIDTH-1:0] high_aligned = {prod_high_s8, {(2 * PART_WIDTH) {1'b0}}};
  wire signed [SCALED_WIDTH-1:0] mid_aligned = {{MID_PAD{1'b0}}, prod_mid_s8, {PART_WIDTH{1'b0}}};
  wire signed [SCALED_WIDTH-1:0] low_aligned = {{LOW_PAD{1'b0}}, prod_low_s8};

  reg signed [SCALED_WIDTH-1:0] scaled_s9;
  reg signed [NOISE_ROUND_WIDTH-1:0] noise_round_s9;

  always @(posedge clk) begin
    scaled_s9      <= high_aligned + mid_aligned + low_aligned;
    noise_round_s9 <= noise_round_s8;
  end

  // ---------------------------------------------------------------------------
  // Stage 10: noise, rounding and shift
  // ---------------------------------------------------------------------------
  // noise_round already holds nu + 2^7, so one add gives both the noise term
  // nu * 2^21 and the rounding constant 2^28.
  wire noise_sign = noise_round_s9[NOISE_ROUND_WIDTH-1];
  wire signed [SCALED_WIDTH-1:0] noise_aligned = {
    {NOISE_PAD{noise_sign}}, noise_round_s9, {HCE_NOISE_ALIGN{1'b0}}
  };
  wire signed [SCALED_WIDTH-1:0] total = scaled_s9 + noise_aligned;

  always @(posedge clk) begin
    value <= total[SCALED_WIDTH-1:HCE_OUT_SHIFT];
  end

endmodule
