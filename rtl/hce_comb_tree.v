// ============================================================================
// hce_comb_tree.v  Exact 12-tap sum of one component
// ============================================================================

module hce_comb_tree (
    clk,
    pairs,
    sum
);

  `include "hce_params.vh"

  localparam TERMS = 2 * HCE_TAPS;
  localparam SUM_WIDTH = HCE_COEF_WIDTH + HCE_INTERP_WIDTH + 4;
  localparam SPLIT = SUM_WIDTH / 2;
  localparam UPPER = SUM_WIDTH - SPLIT;

  input wire clk;
  input wire [TERMS*SUM_WIDTH-1:0] pairs;
  output wire signed [SUM_WIDTH-1:0] sum;

  // Every tap product lies within +-2^35, so the sum of 12 fits 40 bits
  // although the usual bound asks for 41. The pairs and the reduction below
  // are taken modulo 2^40 and are exact for that reason.

  // ---------------------------------------------------------------------------
  // Stage 4: carry-save reduction of 24 vectors to 2
  // ---------------------------------------------------------------------------
  wire [2*SUM_WIDTH-1:0] pair;

  hce_csa #(
      .WIDTH     (SUM_WIDTH),
      .INPUTS    (TERMS),
      .OUTPUTS   (2),
      .END_AROUND(0)
  ) u_csa (
      .terms(pairs),
      .sums (pair)
  );

  reg [SUM_WIDTH-1:0] first_s4;
  reg [SUM_WIDTH-1:0] second_s4;

  always @(posedge clk) begin
    first_s4  <= pair[0+:SUM_WIDTH];
    second_s4 <= pair[SUM_WIDTH+:SUM_WIDTH];
  end

  // ---------------------------------------------------------------------------
  // Stage 5: add of the low half
  // ---------------------------------------------------------------------------
  wire [SPLIT:0] low_total = {1'b0, first_s4[SPLIT-1:0]} + {1'b0, second_s4[SPLIT-1:0]};

  reg [SPLIT-1:0] low_s5;
  reg carry_s5;
  reg [UPPER-1:0] first_s5;
  reg [UPPER-1:0] second_s5;

  always @(posedge clk) begin
    low_s5    <= low_total[SPLIT-1:0];
    carry_s5  <= low_total[SPLIT];
    first_s5  <= first_s4[SUM_WIDTH-1:SPLIT];
    second_s5 <= second_s4[SUM_WIDTH-1:SPLIT];
  end

  // ---------------------------------------------------------------------------
  // Stage 6: add of the high half
  // ---------------------------------------------------------------------------
  reg [UPPER-1:0] high_s6;
  reg [SPLIT-1:0] low_s6;

  always @(posedge clk) begin
    high_s6 <= first_s5 + second_s5 + {{(UPPER - 1) {1'b0}}, carry_s5};
    low_s6  <= low_s5;
  end

  assign sum = {high_s6, low_s6};

endmodule
