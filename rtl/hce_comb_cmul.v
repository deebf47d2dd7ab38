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
  localparam LOW_WIDTH = HCE_INTERP_WIDTH / 2;
  localparam HIGH_WIDTH = HCE_INTERP_WIDTH - LOW_WIDTH;
  localparam LOW_PART = HCE_COEF_WIDTH + LOW_WIDTH;
  localparam HIGH_PART = PRODUCT_WIDTH - LOW_WIDTH;
  localparam TERM_WIDTH = PRODUCT_WIDTH + 1;
  localparam LOW_PAD = TERM_WIDTH - LOW_PART;
  localparam HIGH_PAD = TERM_WIDTH - HIGH_PART - LOW_WIDTH;

  input wire clk;
  input wire [2*HCE_COEF_WIDTH-1:0] coef;
  input wire [2*HCE_INTERP_WIDTH-1:0] sample;
  output reg signed [TERM_WIDTH-1:0] term_i;
  output reg signed [TERM_WIDTH-1:0] term_q;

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
  // Each 18 x 18 product is taken as two 18 x 9 parts, split at sample bit 9,
  // and the parts are summed in stage 3 beside the real and imaginary adds.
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
  // Stage 3: real and imaginary parts
  // ---------------------------------------------------------------------------
  // One extra bit is needed because cI * yQ + cQ * yI reaches +2^35 when all
  // four operands sit at -2^17.
  function signed [TERM_WIDTH-1:0] join_parts;
    input [HIGH_PART-1:0] high;
    input [LOW_PART-1:0] low;
    begin
      join_parts = {{HIGH_PAD{high[HIGH_PART-1]}}, high, {LOW_WIDTH{1'b0}}} +
          {{LOW_PAD{low[LOW_PART-1]}}, low};
    end
  endfunction

  wire signed [TERM_WIDTH-1:0] wide_ii = join_parts(part_ii_high_s2, part_ii_low_s2);
  wire signed [TERM_WIDTH-1:0] wide_qq = join_parts(part_qq_high_s2, part_qq_low_s2);
  wire signed [TERM_WIDTH-1:0] wide_iq = join_parts(part_iq_high_s2, part_iq_low_s2);
  wire signed [TERM_WIDTH-1:0] wide_qi = join_parts(part_qi_high_s2, part_qi_low_s2);

  always @(posedge clk) begin
    term_i <= wide_ii - wide_qq;
    term_q <= wide_iq + wide_qi;
  end

endmodule
