// ============================================================================
// hce_tap_rotate.v  Sine, cosine and complex coefficient of one lane
// ============================================================================

module hce_tap_rotate (
    clk,
    phase_s25,
    poffset_s25,
    gain_i_s26,
    gain_q_s26,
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
  localparam GB = SW + 1;
  localparam MW = VW + 2;
  localparam COEF_SHIFT = 16;
  localparam PRODUCTS = 3;
  localparam ROWS = MW + 2;
  localparam [ANGLE_WIDTH-1:0] ANGLE_ROUND = 1 << (ROUND_SHIFT - 1);

  // Products are kept modulo 2^PW, which holds every bit of the coefficient
  localparam PW = COEF_SHIFT + CW;
  localparam LOW_WIDTH = COEF_SHIFT + 1;
  localparam HIGH_WIDTH = PW - LOW_WIDTH;

  input wire clk;
  input wire [ANGLE_WIDTH-1:0] phase_s25;
  input wire [ANGLE_WIDTH-1:0] poffset_s25;
  input wire [GW-1:0] gain_i_s26;
  input wire [GW-1:0] gain_q_s26;
  input wire enable_s30;
  output reg [2*CW-1:0] coef_s31;

  // ==========================================================================
  // Quadrant and folded index of the rounded angle, registered at E(m + 26)
  // ==========================================================================
  // Indices past the octant are folded to 1024 - i, so each table only
  // covers 0 to 512, and s and c swap places.
  reg  [            1:0] quadrant_s26;
  reg                    fold_s26;
  reg  [INDEX_WIDTH-1:0] index_s26;

  wire [ANGLE_WIDTH-1:0] angle_sum = phase_s25 + poffset_s25 + ANGLE_ROUND;
  wire [         AB-1:0] angle = angle_sum[ANGLE_WIDTH-1:ROUND_SHIFT];
  wire                   unused_angle_fraction = &{1'b0, angle_sum[ROUND_SHIFT-1:0]};
  wire [INDEX_WIDTH-1:0] index = angle[INDEX_WIDTH-1:0];
  wire                   fold = index[INDEX_WIDTH-1];
  wire [INDEX_WIDTH-1:0] mirror = -index;

  always @(posedge clk) begin
    quadrant_s26 <= angle[AB-1:INDEX_WIDTH];
    fold_s26     <= fold;
    index_s26    <= fold ? mirror : index;
  end

  // ==========================================================================
  // Magnitudes, signs and gain sum, registered at E(m + 27)
  // ==========================================================================
  wire [VW-1:0] lower;
  wire [VW-1:0] upper;
  reg  [VW-1:0] cos_mag_s27;
  reg  [VW-1:0] sin_mag_s27;
  reg           cos_neg_s27;
  reg           sin_neg_s27;
  reg  [GW-1:0] gain_i_s27;
  reg  [GW-1:0] gain_q_s27;
  reg  [  GW:0] gain_sum_s27;

  hce_tap_trig u_trig (
      .index(index_s26),
      .lower(lower),
      .upper(upper)
  );

  wire swap = quadrant_s26[0] ^ fold_s26;

  always @(posedge clk) begin
    cos_mag_s27  <= swap ? lower : upper;
    sin_mag_s27  <= swap ? upper : lower;
    cos_neg_s27  <= quadrant_s26[1] ^ quadrant_s26[0];
    sin_neg_s27  <= quadrant_s26[1];
    gain_i_s27   <= gain_i_s26;
    gain_q_s27   <= gain_q_s26;
    gain_sum_s27 <= {gain_i_s26[GW-1], gain_i_s26} + {gain_q_s26[GW-1], gain_q_s26};
  end

  // ==========================================================================
  // Product operands, registered at E(m + 28)
  // ==========================================================================
  // The coefficient is formed with three products, as
  //   cI = k1 + k3 and cQ = k1 + k2, where
  //   k1 = C * (gI + gQ), k2 = gI * (S - C), k3 = -gQ * (S + C),
  // so every operand feeds a single product. S - C and S + C are the sum or
  // the difference of the magnitudes, and all signs go onto the gains.
  function [GB-1:0] signed_gain;
    input [GW:0] gain;
    input negate;
    reg [GB-1:0] wide;
    begin
      wide = {gain[GW], gain};
      signed_gain = negate ? -wide : wide;
    end
  endfunction

  wire [MW-1:0] mag_sum = {2'b00, sin_mag_s27} + {2'b00, cos_mag_s27};
  wire [MW-1:0] mag_diff = {2'b00, sin_mag_s27} - {2'b00, cos_mag_s27};
  wire mixed = sin_neg_s27 ^ cos_neg_s27;

  reg [PRODUCTS*MW-1:0] mag_s28;
  reg [PRODUCTS*GB-1:0] gain_s28;

  always @(posedge clk) begin
    mag_s28 <= {mixed ? mag_diff : mag_sum, mixed ? mag_sum : mag_diff, {2'b00, cos_mag_s27}};
    gain_s28 <= {
      signed_gain({gain_q_s27[GW-1], gain_q_s27}, ~sin_neg_s27),
      signed_gain({gain_i_s27[GW-1], gain_i_s27}, sin_neg_s27),
      signed_gain(gain_sum_s27, cos_neg_s27)
    };
  end

  // ==========================================================================
  // Real and imaginary parts in carry-save form, registered at E(m + 29)
  // ==========================================================================
  // Row i of a product is the gain times bit i of the magnitude, and the
  // sign bit of the magnitude takes ~gain plus one. Each row is biased by
  // 2^(GB - 1) to make it positive, and SIGN_FIX takes the biases back. k1
  // carries the rounding half, because both parts use it once. No carry is
  // propagated in this stage. The constant function runs during elaboration
  // only, so it is left out of coverage.
  /* verilator coverage_off */
  function [PW-1:0] sign_fix;
    input integer rows;
    reg [PW-1:0] one;
    integer i;
    begin
      one = {{(PW - 1) {1'b0}}, 1'b1};
      sign_fix = {PW{1'b0}};
      for (i = 0; i < rows; i = i + 1) begin
        sign_fix = sign_fix - (one << (GB - 1 + i));
      end
    end
  endfunction
  /* verilator coverage_on */

  localparam [PW-1:0] SIGN_FIX = sign_fix(MW);
  localparam [PW-1:0] ROUND_HALF = 1 << (COEF_SHIFT - 1);

  wire [PRODUCTS*2*PW-1:0] products;

  genvar product;
  genvar row;
  generate
    for (product = 0; product < PRODUCTS; product = product + 1) begin : g_product
      wire [MW-1:0] mag = mag_s28[product*MW+:MW];
      wire [GB-1:0] gain = gain_s28[product*GB+:GB];
      wire [ROWS*PW-1:0] terms;

      for (row = 0; row < MW; row = row + 1) begin : g_row
        wire [GB-1:0] picked;
        if (row < MW - 1) begin : g_plain
          assign picked = mag[row] ? gain : {GB{1'b0}};
        end else begin : g_sign
          assign picked = mag[row] ? ~gain : {GB{1'b0}};
        end
        wire [GB-1:0] biased = {~picked[GB-1], picked[GB-2:0]};
        assign terms[row*PW+:PW] = {{(PW - GB) {1'b0}}, biased} << row;
      end

      assign terms[MW*PW+:PW] = {{(PW - 1) {1'b0}}, mag[MW-1]} << (MW - 1);
      assign terms[(MW+1)*PW+:PW] = (product == 0) ? SIGN_FIX + ROUND_HALF : SIGN_FIX;

      hce_csa #(
          .WIDTH     (PW),
          .INPUTS    (ROWS),
          .OUTPUTS   (2),
          .END_AROUND(0)
      ) u_rows (
          .terms(terms),
          .sums (products[product*2*PW+:2*PW])
      );
    end
  endgenerate

  wire [2*PW-1:0] k1 = products[0+:2*PW];
  wire [2*PW-1:0] k2 = products[2*PW+:2*PW];
  wire [2*PW-1:0] k3 = products[4*PW+:2*PW];
  wire [2*PW-1:0] part_i;
  wire [2*PW-1:0] part_q;
  reg  [2*PW-1:0] part_i_s29;
  reg  [2*PW-1:0] part_q_s29;

  hce_csa #(
      .WIDTH     (PW),
      .INPUTS    (4),
      .OUTPUTS   (2),
      .END_AROUND(0)
  ) u_part_i (
      .terms({k3, k1}),
      .sums (part_i)
  );

  hce_csa #(
      .WIDTH     (PW),
      .INPUTS    (4),
      .OUTPUTS   (2),
      .END_AROUND(0)
  ) u_part_q (
      .terms({k2, k1}),
      .sums (part_q)
  );

  always @(posedge clk) begin
    part_i_s29 <= part_i;
    part_q_s29 <= part_q;
  end

  // ==========================================================================
  // Low halves and their carries, registered at E(m + 30)
  // ==========================================================================
  // Only bit 16 of each low half is kept, with the carry out of it
  wire [LOW_WIDTH:0] low_i = {1'b0, part_i_s29[0+:LOW_WIDTH]} + {1'b0, part_i_s29[PW+:LOW_WIDTH]};
  wire [LOW_WIDTH:0] low_q = {1'b0, part_q_s29[0+:LOW_WIDTH]} + {1'b0, part_q_s29[PW+:LOW_WIDTH]};
  wire unused_low_bits = &{1'b0, low_i[LOW_WIDTH-2:0], low_q[LOW_WIDTH-2:0]};

  reg [1:0] low_i_s30;
  reg [1:0] low_q_s30;
  reg [2*HIGH_WIDTH-1:0] high_i_s30;
  reg [2*HIGH_WIDTH-1:0] high_q_s30;

  always @(posedge clk) begin
    low_i_s30  <= low_i[LOW_WIDTH:LOW_WIDTH-1];
    low_q_s30  <= low_q[LOW_WIDTH:LOW_WIDTH-1];
    high_i_s30 <= {part_i_s29[PW+LOW_WIDTH+:HIGH_WIDTH], part_i_s29[LOW_WIDTH+:HIGH_WIDTH]};
    high_q_s30 <= {part_q_s29[PW+LOW_WIDTH+:HIGH_WIDTH], part_q_s29[LOW_WIDTH+:HIGH_WIDTH]};
  end

  // ==========================================================================
  // Rounded coefficient, registered at E(m + 31)
  // ==========================================================================
  function [CW-1:0] finish;
    input [2*HIGH_WIDTH-1:0] high;
    input [1:0] low;
    reg [HIGH_WIDTH-1:0] sum;
    begin
      sum = high[0+:HIGH_WIDTH] + high[HIGH_WIDTH+:HIGH_WIDTH] + {{(HIGH_WIDTH - 1) {1'b0}}, low[1]};
      finish = {sum, low[0]};
    end
  endfunction

  always @(posedge clk) begin
    coef_s31 <= enable_s30 ?
        {finish(high_q_s30, low_q_s30), finish(high_i_s30, low_i_s30)} : {(2 * CW) {1'b0}};
  end

endmodule
