// ============================================================================
// hce_comb_scale.v  Attenuation, noise add and rounding
// ============================================================================

module hce_comb_scale (
    clk,
    rst_n,
    sum,
    att,
    noise_round,
    value
);

  `include "hce_params.vh"

  localparam SUM_WIDTH = HCE_COEF_WIDTH + HCE_INTERP_WIDTH + 4;
  localparam PARTS = 5;
  localparam PART_WIDTH = SUM_WIDTH / PARTS;
  localparam TOP_BASE = (PARTS - 1) * PART_WIDTH;
  localparam TOP_WIDTH = SUM_WIDTH - TOP_BASE;
  localparam PART_PROD_WIDTH = PART_WIDTH + HCE_ATT_WIDTH;
  localparam TOP_PROD_WIDTH = TOP_WIDTH + HCE_ATT_WIDTH + 1;
  localparam SCALED_WIDTH = SUM_WIDTH + HCE_ATT_WIDTH + 1;
  localparam NOISE_ROUND_WIDTH = HCE_NOISE_WIDTH + 1;
  localparam VALUE_WIDTH = SCALED_WIDTH - HCE_OUT_SHIFT;
  localparam VALUE_LOW = VALUE_WIDTH / 2;
  localparam VALUE_HIGH = VALUE_WIDTH - VALUE_LOW;
  localparam NOISE_PAD = SCALED_WIDTH - NOISE_ROUND_WIDTH - HCE_NOISE_ALIGN;
  localparam TOP_PAD = SCALED_WIDTH - TOP_PROD_WIDTH - TOP_BASE;

  input wire clk;
  input wire rst_n;
  input wire [SUM_WIDTH-1:0] sum;
  input wire [HCE_ATT_WIDTH-1:0] att;
  input wire [NOISE_ROUND_WIDTH-1:0] noise_round;
  output wire signed [VALUE_WIDTH-1:0] value;

  // ---------------------------------------------------------------------------
  // Attenuation, one copy per unit
  // ---------------------------------------------------------------------------
  // Each of the eight units samples ATT itself at stage 6. One shared
  // register would drive 40 multipliers and miss the clock.
  reg [HCE_ATT_WIDTH-1:0] att_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      att_s6 <= HCE_ATT_UNITY;
    end else begin
      att_s6 <= att;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: partial products
  // ---------------------------------------------------------------------------
  // The 40 x 16 product is cut into five 8 x 16 products. Only the top part
  // of the sum carries the sign.
  wire [PARTS*SCALED_WIDTH-1:0] prod_aligned;

  genvar p;
  generate
    for (p = 0; p < PARTS - 1; p = p + 1) begin : g_part
      localparam PAD = SCALED_WIDTH - PART_PROD_WIDTH - p * PART_WIDTH;

      wire [PART_WIDTH-1:0] field = sum[p*PART_WIDTH+:PART_WIDTH];
      reg [PART_PROD_WIDTH-1:0] prod_s7;

      always @(posedge clk) begin
        prod_s7 <= field * att_s6;
      end

      if (p == 0) begin : g_base
        assign prod_aligned[0+:SCALED_WIDTH] = {{PAD{1'b0}}, prod_s7};
      end else begin : g_shift
        assign prod_aligned[p*SCALED_WIDTH+:SCALED_WIDTH] = {
          {PAD{1'b0}}, prod_s7, {(p * PART_WIDTH) {1'b0}}
        };
      end
    end
  endgenerate

  wire signed [TOP_WIDTH-1:0] sum_top = sum[SUM_WIDTH-1:TOP_BASE];
  wire signed [HCE_ATT_WIDTH:0] att_signed = {1'b0, att_s6};

  reg signed [TOP_PROD_WIDTH-1:0] prod_top_s7;

  always @(posedge clk) begin
    prod_top_s7 <= sum_top * att_signed;
  end

  assign prod_aligned[(PARTS-1)*SCALED_WIDTH+:SCALED_WIDTH] = {
    {TOP_PAD{prod_top_s7[TOP_PROD_WIDTH-1]}}, prod_top_s7, {TOP_BASE{1'b0}}
  };

  // ---------------------------------------------------------------------------
  // Stage 8: carry-save sum with the noise, carry into the kept bits
  // ---------------------------------------------------------------------------
  // noise_round already holds nu + 2^7, so one more term gives both the noise
  // nu * 2^21 and the rounding constant 2^28. The bits below the shift are
  // added only for their carry.
  wire noise_sign = noise_round[NOISE_ROUND_WIDTH-1];
  wire [SCALED_WIDTH-1:0] noise_aligned = {
    {NOISE_PAD{noise_sign}}, noise_round, {HCE_NOISE_ALIGN{1'b0}}
  };

  wire [2*SCALED_WIDTH-1:0] pair;

  hce_csa #(
      .WIDTH     (SCALED_WIDTH),
      .INPUTS    (PARTS + 1),
      .OUTPUTS   (2),
      .END_AROUND(0)
  ) u_csa (
      .terms({noise_aligned, prod_aligned}),
      .sums (pair)
  );

  wire [SCALED_WIDTH-1:0] first = pair[0+:SCALED_WIDTH];
  wire [SCALED_WIDTH-1:0] second = pair[SCALED_WIDTH+:SCALED_WIDTH];
  // Only the carry out of the dropped bits is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HCE_OUT_SHIFT:0] dropped = {1'b0, first[HCE_OUT_SHIFT-1:0]} +
      {1'b0, second[HCE_OUT_SHIFT-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  reg carry_s8;
  reg [VALUE_WIDTH-1:0] first_s8;
  reg [VALUE_WIDTH-1:0] second_s8;

  always @(posedge clk) begin
    carry_s8  <= dropped[HCE_OUT_SHIFT];
    first_s8  <= first[SCALED_WIDTH-1:HCE_OUT_SHIFT];
    second_s8 <= second[SCALED_WIDTH-1:HCE_OUT_SHIFT];
  end

  // ---------------------------------------------------------------------------
  // Stage 9: add of the low value bits
  // ---------------------------------------------------------------------------
  wire [VALUE_LOW:0] low_total = {1'b0, first_s8[VALUE_LOW-1:0]} +
      {1'b0, second_s8[VALUE_LOW-1:0]} + {{VALUE_LOW{1'b0}}, carry_s8};

  reg [VALUE_LOW-1:0] low_s9;
  reg carry_s9;
  reg [VALUE_HIGH-1:0] first_s9;
  reg [VALUE_HIGH-1:0] second_s9;

  always @(posedge clk) begin
    low_s9    <= low_total[VALUE_LOW-1:0];
    carry_s9  <= low_total[VALUE_LOW];
    first_s9  <= first_s8[VALUE_WIDTH-1:VALUE_LOW];
    second_s9 <= second_s8[VALUE_WIDTH-1:VALUE_LOW];
  end

  // ---------------------------------------------------------------------------
  // Stage 10: add of the high value bits
  // ---------------------------------------------------------------------------
  reg [VALUE_HIGH-1:0] high_s10;
  reg [VALUE_LOW-1:0] low_s10;

  always @(posedge clk) begin
    high_s10 <= first_s9 + second_s9 + {{(VALUE_HIGH - 1) {1'b0}}, carry_s9};
    low_s10  <= low_s9;
  end

  assign value = {high_s10, low_s10};

endmodule
