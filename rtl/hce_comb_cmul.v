// ============================================================================
// hce_comb_cmul.v  Complex product of one tap and lane
// ============================================================================

module hce_comb_cmul (
    clk,
    coef,
    sample,
    term_i,
    term_q
);

  `include "hce_params.vh"

  localparam PRODUCT_WIDTH = HCE_COEF_WIDTH + HCE_INTERP_WIDTH;
  localparam TERM_WIDTH = PRODUCT_WIDTH + 1;

  input wire clk;
  input wire [2*HCE_COEF_WIDTH-1:0] coef;
  input wire [2*HCE_INTERP_WIDTH-1:0] sample;
  output reg signed [TERM_WIDTH-1:0] term_i;
  output reg signed [TERM_WIDTH-1:0] term_q;

  wire signed [HCE_COEF_WIDTH-1:0] coef_i = coef[HCE_COEF_WIDTH-1:0];
  wire signed [HCE_COEF_WIDTH-1:0] coef_q = coef[2*HCE_COEF_WIDTH-1:HCE_COEF_WIDTH];
  wire signed [HCE_INTERP_WIDTH-1:0] sample_i = sample[HCE_INTERP_WIDTH-1:0];
  wire signed [HCE_INTERP_WIDTH-1:0] sample_q = sample[2*HCE_INTERP_WIDTH-1:HCE_INTERP_WIDTH];

  // ---------------------------------------------------------------------------
  // Stage 1: four real products
  // ---------------------------------------------------------------------------
  reg signed [PRODUCT_WIDTH-1:0] prod_ii_s1;
  reg signed [PRODUCT_WIDTH-1:0] prod_qq_s1;
  reg signed [PRODUCT_WIDTH-1:0] prod_iq_s1;
  reg signed [PRODUCT_WIDTH-1:0] prod_qi_s1;

  always @(posedge clk) begin
    prod_ii_s1 <= coef_i * sample_i;
    prod_qq_s1 <= coef_q * sample_q;
    prod_iq_s1 <= coef_i * sample_q;
    prod_qi_s1 <= coef_q * sample_i;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: real and imaginary parts
  // ---------------------------------------------------------------------------
  // One extra bit is needed because cI * yQ + cQ * yI reaches +2^35 when all
  // four operands sit at -2^17.
  wire signed [TERM_WIDTH-1:0] wide_ii = {prod_ii_s1[PRODUCT_WIDTH-1], prod_ii_s1};
  wire signed [TERM_WIDTH-1:0] wide_qq = {prod_qq_s1[PRODUCT_WIDTH-1], prod_qq_s1};
  wire signed [TERM_WIDTH-1:0] wide_iq = {prod_iq_s1[PRODUCT_WIDTH-1], prod_iq_s1};
  wire signed [TERM_WIDTH-1:0] wide_qi = {prod_qi_s1[PRODUCT_WIDTH-1], prod_qi_s1};

  always @(posedge clk) begin
    term_i <= wide_ii - wide_qq;
    term_q <= wide_iq + wide_qi;
  end

endmodule
