// ============================================================================
// hce_comb_cmul.v  Complex product of one tap and lane
// ============================================================================

module hce_comb_cmul (
    clk,
    coef,
    sample,
    parts_i,
    parts_q
);

  `include "hce_params.vh"

  localparam PARTS = 3;
  localparam PART_WIDTH = HCE_INTERP_WIDTH / PARTS;
  localparam TOP_BASE = (PARTS - 1) * PART_WIDTH;
  localparam TOP_WIDTH = HCE_INTERP_WIDTH - TOP_BASE;
  localparam PROD_WIDTH = HCE_COEF_WIDTH + PART_WIDTH;
  localparam FIELD_WIDTH = PROD_WIDTH + 1;

  input wire clk;
  input wire [2*HCE_COEF_WIDTH-1:0] coef;
  input wire [2*HCE_INTERP_WIDTH-1:0] sample;
  output wire [PARTS*FIELD_WIDTH-1:0] parts_i;
  output wire [PARTS*FIELD_WIDTH-1:0] parts_q;

  // ---------------------------------------------------------------------------
  // Stage 1: operands
  // ---------------------------------------------------------------------------
  // The operands are registered again at the unit border, because the
  // registers that drive them sit in other units and each operand feeds
  // twelve partial products.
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
  // Stages 2 and 3: partial products, then real and imaginary fields
  // ---------------------------------------------------------------------------
  // Each 18 x 18 product is taken as three 18 x 6 parts, split at sample
  // bits 6 and 12. Only the top sample field carries the sign. The fields of
  // a part are summed apart and joined in the tree, 6 bits apart.
  genvar p;
  generate
    for (p = 0; p < PARTS; p = p + 1) begin : g_part
      wire signed [PART_WIDTH:0] field_i;
      wire signed [PART_WIDTH:0] field_q;

      if (p == PARTS - 1) begin : g_top
        wire signed [TOP_WIDTH-1:0] top_i = sample_i_s1[HCE_INTERP_WIDTH-1:TOP_BASE];
        wire signed [TOP_WIDTH-1:0] top_q = sample_q_s1[HCE_INTERP_WIDTH-1:TOP_BASE];

        assign field_i = top_i;
        assign field_q = top_q;
      end else begin : g_low
        assign field_i = {1'b0, sample_i_s1[p*PART_WIDTH+:PART_WIDTH]};
        assign field_q = {1'b0, sample_q_s1[p*PART_WIDTH+:PART_WIDTH]};
      end

      reg signed [PROD_WIDTH-1:0] part_ii_s2;
      reg signed [PROD_WIDTH-1:0] part_qq_s2;
      reg signed [PROD_WIDTH-1:0] part_iq_s2;
      reg signed [PROD_WIDTH-1:0] part_qi_s2;

      always @(posedge clk) begin
        part_ii_s2 <= coef_i_s1 * field_i;
        part_qq_s2 <= coef_q_s1 * field_q;
        part_iq_s2 <= coef_i_s1 * field_q;
        part_qi_s2 <= coef_q_s1 * field_i;
      end

      wire signed [FIELD_WIDTH-1:0] ii = {part_ii_s2[PROD_WIDTH-1], part_ii_s2};
      wire signed [FIELD_WIDTH-1:0] qq = {part_qq_s2[PROD_WIDTH-1], part_qq_s2};
      wire signed [FIELD_WIDTH-1:0] iq = {part_iq_s2[PROD_WIDTH-1], part_iq_s2};
      wire signed [FIELD_WIDTH-1:0] qi = {part_qi_s2[PROD_WIDTH-1], part_qi_s2};

      reg [FIELD_WIDTH-1:0] real_s3;
      reg [FIELD_WIDTH-1:0] imag_s3;

      always @(posedge clk) begin
        real_s3 <= ii - qq;
        imag_s3 <= iq + qi;
      end

      assign parts_i[p*FIELD_WIDTH+:FIELD_WIDTH] = real_s3;
      assign parts_q[p*FIELD_WIDTH+:FIELD_WIDTH] = imag_s3;
    end
  endgenerate

endmodule
