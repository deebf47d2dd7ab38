// ============================================================================
// hce_comb_cmul.v  Complex product of one tap and lane, carry-save
// ============================================================================

module hce_comb_cmul (
    clk,
    coef,
    sample,
    pair_i,
    pair_q
);

  `include "hce_params.vh"

  localparam A_WIDTH = HCE_COEF_WIDTH;
  localparam B_WIDTH = HCE_INTERP_WIDTH;
  localparam ROWS = 2 * B_WIDTH;
  localparam TERMS = 6;
  localparam ROW_WIDTH = A_WIDTH + B_WIDTH + 1;
  localparam SUM_WIDTH = HCE_COEF_WIDTH + HCE_INTERP_WIDTH + 4;

  // Each row holds A_WIDTH bits of the coefficient, with the top bit
  // complemented, and the rows of a subtracted term are complemented whole.
  // The constants this leaves add up to -(2^A - 1)(2^B - 1) for the real part
  // and one more for the imaginary part, and enter as one more term.
  localparam [SUM_WIDTH-1:0] A_MAX = {{(SUM_WIDTH - A_WIDTH) {1'b0}}, {A_WIDTH{1'b1}}};
  localparam [SUM_WIDTH-1:0] B_MAX = {{(SUM_WIDTH - B_WIDTH) {1'b0}}, {B_WIDTH{1'b1}}};
  localparam [SUM_WIDTH-1:0] REAL_FIX = {SUM_WIDTH{1'b0}} - A_MAX * B_MAX;
  localparam [SUM_WIDTH-1:0] IMAG_FIX = REAL_FIX + 1'b1;

  input wire clk;
  input wire [2*HCE_COEF_WIDTH-1:0] coef;
  input wire [2*HCE_INTERP_WIDTH-1:0] sample;
  output wire [2*SUM_WIDTH-1:0] pair_i;
  output wire [2*SUM_WIDTH-1:0] pair_q;

  // ---------------------------------------------------------------------------
  // Stage 1: operands
  // ---------------------------------------------------------------------------
  // The operands are registered again at the unit border, because the
  // registers that drive them sit in other units and each operand bit feeds
  // 36 partial product bits.
  reg [A_WIDTH-1:0] coef_i_s1;
  reg [A_WIDTH-1:0] coef_q_s1;
  reg [B_WIDTH-1:0] sample_i_s1;
  reg [B_WIDTH-1:0] sample_q_s1;

  always @(posedge clk) begin
    coef_i_s1   <= coef[HCE_COEF_WIDTH-1:0];
    coef_q_s1   <= coef[2*HCE_COEF_WIDTH-1:HCE_COEF_WIDTH];
    sample_i_s1 <= sample[HCE_INTERP_WIDTH-1:0];
    sample_q_s1 <= sample[2*HCE_INTERP_WIDTH-1:HCE_INTERP_WIDTH];
  end

  // ---------------------------------------------------------------------------
  // Stage 2: partial product rows, carry-save reduction of 36 to 6
  // ---------------------------------------------------------------------------
  // The real part is cI yI - cQ yQ and the imaginary part cI yQ + cQ yI. The
  // rows stay non-negative and sum below 2^37, so no carry is lost.
  wire [ROWS*ROW_WIDTH-1:0] rows_i;
  wire [ROWS*ROW_WIDTH-1:0] rows_q;

  genvar j;
  generate
    for (j = 0; j < B_WIDTH; j = j + 1) begin : g_row
      localparam TOP = (j == B_WIDTH - 1);

      wire [A_WIDTH-1:0] ii = {
        ~(coef_i_s1[A_WIDTH-1] & sample_i_s1[j]),
        coef_i_s1[A_WIDTH-2:0] & {(A_WIDTH - 1) {sample_i_s1[j]}}
      };
      wire [A_WIDTH-1:0] qq = {
        ~(coef_q_s1[A_WIDTH-1] & sample_q_s1[j]),
        coef_q_s1[A_WIDTH-2:0] & {(A_WIDTH - 1) {sample_q_s1[j]}}
      };
      wire [A_WIDTH-1:0] iq = {
        ~(coef_i_s1[A_WIDTH-1] & sample_q_s1[j]),
        coef_i_s1[A_WIDTH-2:0] & {(A_WIDTH - 1) {sample_q_s1[j]}}
      };
      wire [A_WIDTH-1:0] qi = {
        ~(coef_q_s1[A_WIDTH-1] & sample_i_s1[j]),
        coef_q_s1[A_WIDTH-2:0] & {(A_WIDTH - 1) {sample_i_s1[j]}}
      };

      // The top sample bit weighs -2^17, so its row is subtracted
      wire [A_WIDTH-1:0] ii_row = TOP ? ~ii : ii;
      wire [A_WIDTH-1:0] qq_row = TOP ? qq : ~qq;
      wire [A_WIDTH-1:0] iq_row = TOP ? ~iq : iq;
      wire [A_WIDTH-1:0] qi_row = TOP ? ~qi : qi;

      assign rows_i[(2*j)*ROW_WIDTH+:ROW_WIDTH]   = {{(ROW_WIDTH - A_WIDTH) {1'b0}}, ii_row} << j;
      assign rows_i[(2*j+1)*ROW_WIDTH+:ROW_WIDTH] = {{(ROW_WIDTH - A_WIDTH) {1'b0}}, qq_row} << j;
      assign rows_q[(2*j)*ROW_WIDTH+:ROW_WIDTH]   = {{(ROW_WIDTH - A_WIDTH) {1'b0}}, iq_row} << j;
      assign rows_q[(2*j+1)*ROW_WIDTH+:ROW_WIDTH] = {{(ROW_WIDTH - A_WIDTH) {1'b0}}, qi_row} << j;
    end
  endgenerate

  wire [TERMS*ROW_WIDTH-1:0] terms_i;
  wire [TERMS*ROW_WIDTH-1:0] terms_q;

  hce_csa #(
      .WIDTH     (ROW_WIDTH),
      .INPUTS    (ROWS),
      .OUTPUTS   (TERMS),
      .END_AROUND(0)
  ) u_csa_i (
      .terms(rows_i),
      .sums (terms_i)
  );

  hce_csa #(
      .WIDTH     (ROW_WIDTH),
      .INPUTS    (ROWS),
      .OUTPUTS   (TERMS),
      .END_AROUND(0)
  ) u_csa_q (
      .terms(rows_q),
      .sums (terms_q)
  );

  reg [TERMS*ROW_WIDTH-1:0] terms_i_s2;
  reg [TERMS*ROW_WIDTH-1:0] terms_q_s2;

  always @(posedge clk) begin
    terms_i_s2 <= terms_i;
    terms_q_s2 <= terms_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: carry-save reduction with the constant to 2, modulo 2^40
  // ---------------------------------------------------------------------------
  wire [(TERMS+1)*SUM_WIDTH-1:0] wide_i;
  wire [(TERMS+1)*SUM_WIDTH-1:0] wide_q;

  genvar t;
  generate
    for (t = 0; t < TERMS; t = t + 1) begin : g_term
      assign wide_i[t*SUM_WIDTH+:SUM_WIDTH] = {
        {(SUM_WIDTH - ROW_WIDTH) {1'b0}}, terms_i_s2[t*ROW_WIDTH+:ROW_WIDTH]
      };
      assign wide_q[t*SUM_WIDTH+:SUM_WIDTH] = {
        {(SUM_WIDTH - ROW_WIDTH) {1'b0}}, terms_q_s2[t*ROW_WIDTH+:ROW_WIDTH]
      };
    end
  endgenerate

  assign wide_i[TERMS*SUM_WIDTH+:SUM_WIDTH] = REAL_FIX;
  assign wide_q[TERMS*SUM_WIDTH+:SUM_WIDTH] = IMAG_FIX;

  wire [2*SUM_WIDTH-1:0] pair_i_d;
  wire [2*SUM_WIDTH-1:0] pair_q_d;

  hce_csa #(
      .WIDTH     (SUM_WIDTH),
      .INPUTS    (TERMS + 1),
      .OUTPUTS   (2),
      .END_AROUND(0)
  ) u_fix_i (
      .terms(wide_i),
      .sums (pair_i_d)
  );

  hce_csa #(
      .WIDTH     (SUM_WIDTH),
      .INPUTS    (TERMS + 1),
      .OUTPUTS   (2),
      .END_AROUND(0)
  ) u_fix_q (
      .terms(wide_q),
      .sums (pair_q_d)
  );

  reg [2*SUM_WIDTH-1:0] pair_i_s3;
  reg [2*SUM_WIDTH-1:0] pair_q_s3;

  always @(posedge clk) begin
    pair_i_s3 <= pair_i_d;
    pair_q_s3 <= pair_q_d;
  end

  assign pair_i = pair_i_s3;
  assign pair_q = pair_q_s3;

endmodule
