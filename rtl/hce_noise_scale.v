// ============================================================================
// hce_noise_scale.v  Gaussian magnitude to noise sample
// ============================================================================

module hce_noise_scale (
    clk,
    rst_n,
    magnitude,
    sign,
    valid,
    level,
    noise
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_noise_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam G_WIDTH       = HCE_NOISE_G_WIDTH;
  localparam M_WIDTH       = 16;
  localparam E_WIDTH       = 4;
  localparam LEVEL_WIDTH   = M_WIDTH + E_WIDTH;
  localparam PRODUCT_WIDTH = G_WIDTH + M_WIDTH;
  localparam LOW_WIDTH     = PRODUCT_WIDTH / 2;
  localparam HIGH_WIDTH    = PRODUCT_WIDTH - LOW_WIDTH;
  localparam SHIFT_BASE    = 19;   // 20 - E for E = 0, one bit kept for rounding
  localparam SHIFT_MIN     = SHIFT_BASE - 15;
  localparam SHIFTED_WIDTH = PRODUCT_WIDTH - SHIFT_MIN;
  localparam STEP_WIDTH    = E_WIDTH;   // shift past SHIFT_MIN, 15 - E
  localparam KEEP_WIDTH    = HCE_NOISE_WIDTH;
  localparam MAG_WIDTH     = HCE_NOISE_WIDTH - 1;
  localparam [HCE_NOISE_WIDTH-1:0] MAG_MAX = {1'b0, {MAG_WIDTH{1'b1}}};
  // verilog_format: on

  input wire clk;
  input wire rst_n;
  input wire [G_WIDTH-1:0] magnitude;
  input wire sign;
  // Start mask, aligned with stage 4
  input wire valid;
  input wire [LEVEL_WIDTH-1:0] level;
  output reg [HCE_NOISE_WIDTH-1:0] noise;

  // ==========================================================================
  // Level copy of this lane
  // ==========================================================================
  reg [LEVEL_WIDTH-1:0] level_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) level_q <= {LEVEL_WIDTH{1'b0}};
    else level_q <= level;
  end

  // ==========================================================================
  // Stage 1: carry-save product G M
  // ==========================================================================
  // One row of G for each mantissa bit, reduced to a sum and a carry word.
  // The product is below 2^36, so no carry is lost at the top.
  wire [M_WIDTH*PRODUCT_WIDTH-1:0] rows;
  wire [2*PRODUCT_WIDTH-1:0] pair;

  genvar row;
  generate
    for (row = 0; row < M_WIDTH; row = row + 1) begin : g_row
      assign rows[row*PRODUCT_WIDTH+:PRODUCT_WIDTH] = {
        {M_WIDTH{1'b0}}, magnitude & {G_WIDTH{level_q[row]}}
      } << row;
    end
  endgenerate

  hce_csa #(
      .WIDTH     (PRODUCT_WIDTH),
      .INPUTS    (M_WIDTH),
      .OUTPUTS   (2),
      .END_AROUND(0)
  ) u_csa (
      .terms(rows),
      .sums (pair)
  );

  reg [2*PRODUCT_WIDTH-1:0] pair_s1;
  reg [E_WIDTH-1:0] exponent_s1;
  reg sign_s1;

  always @(posedge clk) begin
    pair_s1     <= pair;
    exponent_s1 <= level_q[M_WIDTH+:E_WIDTH];
    sign_s1     <= sign;
  end

  // ==========================================================================
  // Stages 2 and 3: sum of the pair, low half first
  // ==========================================================================
  wire [PRODUCT_WIDTH-1:0] pair_a = pair_s1[0+:PRODUCT_WIDTH];
  wire [PRODUCT_WIDTH-1:0] pair_b = pair_s1[PRODUCT_WIDTH+:PRODUCT_WIDTH];

  reg [LOW_WIDTH:0] low_s2;
  reg [HIGH_WIDTH-1:0] high_a_s2;
  reg [HIGH_WIDTH-1:0] high_b_s2;
  reg [E_WIDTH-1:0] exponent_s2;
  reg sign_s2;

  always @(posedge clk) begin
    low_s2      <= {1'b0, pair_a[LOW_WIDTH-1:0]} + {1'b0, pair_b[LOW_WIDTH-1:0]};
    high_a_s2   <= pair_a[PRODUCT_WIDTH-1:LOW_WIDTH];
    high_b_s2   <= pair_b[PRODUCT_WIDTH-1:LOW_WIDTH];
    exponent_s2 <= exponent_s1;
    sign_s2     <= sign_s1;
  end

  wire [HIGH_WIDTH-1:0] high_sum = high_a_s2 + high_b_s2 +
      {{(HIGH_WIDTH - 1) {1'b0}}, low_s2[LOW_WIDTH]};

  /* verilator lint_off UNUSEDSIGNAL */
  reg [PRODUCT_WIDTH-1:0] product_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [STEP_WIDTH-1:0] step_s3;
  reg sign_s3;

  always @(posedge clk) begin
    product_s3 <= {high_sum, low_s2[LOW_WIDTH-1:0]};
    step_s3    <= ~exponent_s2;
    sign_s3    <= sign_s2;
  end

  // ==========================================================================
  // Stage 4: shift to one bit below the rounding point
  // ==========================================================================
  // rnd(P, 20 - E) is floor((floor(P / 2^(19 - E)) + 1) / 2), so the shift
  // comes first. The rounded value exceeds 2^23 - 1 exactly when the shifted
  // value is 2^24 - 1 or more.
  //
  // The shift by 15 - E is built as four steps, each selected by one
  // registered bit of 15 - E. The exponent then drives 32 selects a bit and
  // no decoder, which keeps its nets short in a large layout.
  wire [SHIFTED_WIDTH-1:0] shift_0 = product_s3[PRODUCT_WIDTH-1:SHIFT_MIN];
  wire [SHIFTED_WIDTH-1:0] shift_1 = step_s3[0] ? shift_0 >> 1 : shift_0;
  wire [SHIFTED_WIDTH-1:0] shift_2 = step_s3[1] ? shift_1 >> 2 : shift_1;
  wire [SHIFTED_WIDTH-1:0] shift_4 = step_s3[2] ? shift_2 >> 4 : shift_2;
  wire [SHIFTED_WIDTH-1:0] shifted = step_s3[3] ? shift_4 >> 8 : shift_4;

  reg [KEEP_WIDTH-1:0] shifted_s4;
  reg saturate_s4;
  reg sign_s4;

  always @(posedge clk) begin
    shifted_s4  <= shifted[KEEP_WIDTH-1:0];
    saturate_s4 <= (|shifted[SHIFTED_WIDTH-1:KEEP_WIDTH]) | (&shifted[KEEP_WIDTH-1:0]);
    sign_s4     <= sign_s3;
  end

  // ==========================================================================
  // Stage 5: rounding, sign, saturation and start mask
  // ==========================================================================
  // The negative value -floor((x + 1) / 2) equals floor(-x / 2), so both
  // signs round with one increment of x or of its complement.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KEEP_WIDTH:0] rounded = ({1'b0, shifted_s4} ^ {(KEEP_WIDTH + 1) {sign_s4}}) + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HCE_NOISE_WIDTH-1:0] limited = sign_s4 ? -MAG_MAX : MAG_MAX;
  wire [HCE_NOISE_WIDTH-1:0] signed_value = saturate_s4 ? limited : rounded[KEEP_WIDTH:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) noise <= {HCE_NOISE_WIDTH{1'b0}};
    else noise <= valid ? signed_value : {HCE_NOISE_WIDTH{1'b0}};
  end

endmodule
