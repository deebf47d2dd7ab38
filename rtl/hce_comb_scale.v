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
  localparam ROWS = HCE_ATT_WIDTH + 1;
  localparam PARTS = 6;
  localparam SCALED_WIDTH = SUM_WIDTH + HCE_ATT_WIDTH + 1;
  localparam NOISE_ROUND_WIDTH = HCE_NOISE_WIDTH + 1;
  localparam VALUE_WIDTH = SCALED_WIDTH - HCE_OUT_SHIFT;
  localparam VALUE_LOW = VALUE_WIDTH / 2;
  localparam VALUE_HIGH = VALUE_WIDTH - VALUE_LOW;
  localparam NOISE_PAD = SCALED_WIDTH - NOISE_ROUND_WIDTH - HCE_NOISE_ALIGN;

  // Each row holds the sum with its sign bit complemented, and the constant
  // row takes off the 2^39 that this adds per row, modulo 2^57
  localparam [SCALED_WIDTH-1:0] SIGN_FIX = {SCALED_WIDTH{1'b0}} -
      ({{(SCALED_WIDTH - HCE_ATT_WIDTH) {1'b0}}, {HCE_ATT_WIDTH{1'b1}}} << (SUM_WIDTH - 1));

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
  // register would drive the rows of all eight and miss the clock.
  reg [HCE_ATT_WIDTH-1:0] att_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      att_s6 <= HCE_ATT_UNITY;
    end else begin
      att_s6 <= att;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: rows of the 40 x 16 product, carry-save reduction to 6
  // ---------------------------------------------------------------------------
  wire [ROWS*SCALED_WIDTH-1:0] rows;

  genvar j;
  generate
    for (j = 0; j < HCE_ATT_WIDTH; j = j + 1) begin : g_row
      wire [SUM_WIDTH-1:0] bits = {
        ~(sum[SUM_WIDTH-1] & att_s6[j]), sum[SUM_WIDTH-2:0] & {(SUM_WIDTH - 1) {att_s6[j]}}
      };

      assign rows[j*SCALED_WIDTH+:SCALED_WIDTH] = {
        {(SCALED_WIDTH - SUM_WIDTH) {1'b0}}, bits
      } << j;
    end
  endgenerate

  assign rows[HCE_ATT_WIDTH*SCALED_WIDTH+:SCALED_WIDTH] = SIGN_FIX;

  wire [PARTS*SCALED_WIDTH-1:0] parts;

  hce_csa #(
      .WIDTH     (SCALED_WIDTH),
      .INPUTS    (ROWS),
      .OUTPUTS   (PARTS),
      .END_AROUND(0)
  ) u_rows_csa (
      .terms(rows),
      .sums (parts)
  );

  reg [PARTS*SCALED_WIDTH-1:0] parts_s7;

  always @(posedge clk) begin
    parts_s7 <= parts;
  end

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
      .terms({noise_aligned, parts_s7}),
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
