// ============================================================================
// hce_comb_tree.v  Exact 12-tap sum of one component
// ============================================================================

module hce_comb_tree (
    clk,
    terms,
    sum
);

  `include "hce_params.vh"

  localparam TERM_WIDTH = HCE_COEF_WIDTH + HCE_INTERP_WIDTH + 1;
  localparam PAIR_WIDTH = TERM_WIDTH + 1;
  localparam QUAD_WIDTH = TERM_WIDTH + 2;
  localparam SUM_WIDTH = TERM_WIDTH + 3;
  localparam PAIRS = HCE_TAPS / 2;
  localparam QUADS = HCE_TAPS / 4;

  input wire clk;
  input wire [HCE_TAPS*TERM_WIDTH-1:0] terms;
  output reg signed [SUM_WIDTH-1:0] sum;

  // The stages below are laid out for 12 terms. Every term lies within
  // +-2^35, so the sum of 12 fits 40 bits although the usual bound asks for 41.

  // ---------------------------------------------------------------------------
  // Stage 4: pairs
  // ---------------------------------------------------------------------------
  reg [PAIRS*PAIR_WIDTH-1:0] pair_s4;

  genvar p;
  generate
    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      wire [TERM_WIDTH-1:0] first = terms[(2*p)*TERM_WIDTH+:TERM_WIDTH];
      wire [TERM_WIDTH-1:0] second = terms[(2*p+1)*TERM_WIDTH+:TERM_WIDTH];
      wire signed [PAIR_WIDTH-1:0] first_wide = {first[TERM_WIDTH-1], first};
      wire signed [PAIR_WIDTH-1:0] second_wide = {second[TERM_WIDTH-1], second};

      always @(posedge clk) begin
        pair_s4[p*PAIR_WIDTH+:PAIR_WIDTH] <= first_wide + second_wide;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 5: quads
  // ---------------------------------------------------------------------------
  reg [QUADS*QUAD_WIDTH-1:0] quad_s5;

  genvar q;
  generate
    for (q = 0; q < QUADS; q = q + 1) begin : g_quad
      wire [PAIR_WIDTH-1:0] first = pair_s4[(2*q)*PAIR_WIDTH+:PAIR_WIDTH];
      wire [PAIR_WIDTH-1:0] second = pair_s4[(2*q+1)*PAIR_WIDTH+:PAIR_WIDTH];
      wire signed [QUAD_WIDTH-1:0] first_wide = {first[PAIR_WIDTH-1], first};
      wire signed [QUAD_WIDTH-1:0] second_wide = {second[PAIR_WIDTH-1], second};

      always @(posedge clk) begin
        quad_s5[q*QUAD_WIDTH+:QUAD_WIDTH] <= first_wide + second_wide;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 6: eight taps, the last four carried
  // ---------------------------------------------------------------------------
  wire [QUAD_WIDTH-1:0] quad_0 = quad_s5[0*QUAD_WIDTH+:QUAD_WIDTH];
  wire [QUAD_WIDTH-1:0] quad_1 = quad_s5[1*QUAD_WIDTH+:QUAD_WIDTH];
  wire [QUAD_WIDTH-1:0] quad_2 = quad_s5[2*QUAD_WIDTH+:QUAD_WIDTH];
  wire signed [SUM_WIDTH-1:0] quad_0_wide = {quad_0[QUAD_WIDTH-1], quad_0};
  wire signed [SUM_WIDTH-1:0] quad_1_wide = {quad_1[QUAD_WIDTH-1], quad_1};

  reg signed [SUM_WIDTH-1:0] octet_s6;
  reg signed [QUAD_WIDTH-1:0] rest_s6;

  always @(posedge clk) begin
    octet_s6 <= quad_0_wide + quad_1_wide;
    rest_s6  <= quad_2;
  end

  // ---------------------------------------------------------------------------
  // Stage 7: total
  // ---------------------------------------------------------------------------
  wire signed [SUM_WIDTH-1:0] rest_wide = {rest_s6[QUAD_WIDTH-1], rest_s6};

  always @(posedge clk) begin
    sum <= octet_s6 + rest_wide;
  end

endmodule
