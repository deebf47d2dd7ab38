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
  localparam LOW_WIDTH     = 16;
  localparam HIGH_WIDTH    = G_WIDTH - LOW_WIDTH;
  localparam PRODUCT_WIDTH = G_WIDTH + M_WIDTH;
  localparam SHIFT_BASE    = 19;   // 20 - E for E = 0, one bit kept for rounding
  localparam SHIFT_MIN     = SHIFT_BASE - 15;
  localparam SHIFTED_WIDTH = PRODUCT_WIDTH - SHIFT_MIN;
  localparam MAG_WIDTH     = HCE_NOISE_WIDTH - 1;
  localparam [SHIFTED_WIDTH-1:0] MAG_MAX = {{(SHIFTED_WIDTH - MAG_WIDTH) {1'b0}}, {MAG_WIDTH{1'b1}}};
  // verilog_format: on

  input wire clk;
  input wire rst_n;
  input wire [G_WIDTH-1:0] magnitude;
  input wire sign;
  // Start mask, aligned with stage 4
  input wire valid;
  input wire [M_WIDTH+E_WIDTH-1:0] level;
  output reg [HCE_NOISE_WIDTH-1:0] noise;

  // ==========================================================================
  // Stage 1: partial products of G M
  // ==========================================================================
  reg [LOW_WIDTH+M_WIDTH-1:0] prod_low_s1;
  reg [HIGH_WIDTH+M_WIDTH-1:0] prod_high_s1;
  reg [E_WIDTH-1:0] exponent_s1;
  reg sign_s1;

  always @(posedge clk) begin
    prod_low_s1  <= magnitude[LOW_WIDTH-1:0] * level[M_WIDTH-1:0];
    prod_high_s1 <= magnitude[G_WIDTH-1:LOW_WIDTH] * level[M_WIDTH-1:0];
    exponent_s1  <= level[M_WIDTH+:E_WIDTH];
    sign_s1      <= sign;
  end

  // ==========================================================================
  // Stage 2: product
  // ==========================================================================
  reg [PRODUCT_WIDTH-1:0] product_s2;
  reg [E_WIDTH-1:0] exponent_s2;
  reg sign_s2;

  always @(posedge clk) begin
    product_s2  <= {prod_high_s1, {LOW_WIDTH{1'b0}}} + {{HIGH_WIDTH{1'b0}}, prod_low_s1};
    exponent_s2 <= exponent_s1;
    sign_s2     <= sign_s1;
  end

  // ==========================================================================
  // Stage 3: shift to one bit below the rounding point
  // ==========================================================================
  // rnd(P, 20 - E) is floor((floor(P / 2^(19 - E)) + 1) / 2), so the shift
  // comes first and the rounding add is a plain increment.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_WIDTH-1:0] shifted = product_s2 >> (SHIFT_BASE - exponent_s2);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [SHIFTED_WIDTH-1:0] shifted_s3;
  reg sign_s3;

  always @(posedge clk) begin
    shifted_s3 <= shifted[SHIFTED_WIDTH-1:0];
    sign_s3    <= sign_s2;
  end

  // ==========================================================================
  // Stage 4: rounding
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SHIFTED_WIDTH:0] rounded = {1'b0, shifted_s3} + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [SHIFTED_WIDTH-1:0] value_s4;
  reg sign_s4;

  always @(posedge clk) begin
    value_s4 <= rounded[SHIFTED_WIDTH:1];
    sign_s4  <= sign_s3;
  end

  // ==========================================================================
  // Stage 5: saturation, sign and start mask
  // ==========================================================================
  wire [MAG_WIDTH-1:0] limited = (value_s4 > MAG_MAX) ? MAG_MAX[MAG_WIDTH-1:0] :
                                                        value_s4[MAG_WIDTH-1:0];
  wire [HCE_NOISE_WIDTH-1:0] signed_value = sign_s4 ? -{1'b0, limited} : {1'b0, limited};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) noise <= {HCE_NOISE_WIDTH{1'b0}};
    else noise <= valid ? signed_value : {HCE_NOISE_WIDTH{1'b0}};
  end

endmodule
