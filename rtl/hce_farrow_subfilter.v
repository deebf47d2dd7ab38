// ============================================================================
// hce_farrow_subfilter.v  Rounded Farrow subfilter outputs of one component
// ============================================================================

module hce_farrow_subfilter (
    clk,
    sum_s2,
    diff_s2,
    b_s4
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "hce_farrow_coef.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // verilog_format: off
  localparam PAIRS       = FARROW_TAPS / 2;
  localparam PAIR_WIDTH  = FARROW_PREADD_WIDTH;
  localparam PAIR_BUS    = PAIRS * PAIR_WIDTH;
  localparam SUM_WIDTH   = FARROW_SUM_WIDTH;
  localparam B_WIDTH     = FARROW_B_WIDTH;
  localparam B_BUS       = (FARROW_ORDER + 1) * B_WIDTH;
  localparam SHIFT       = FARROW_SUB_SHIFT;
  localparam HIGH_WIDTH  = SUM_WIDTH - SHIFT;
  localparam GROUPS      = 2;
  localparam [SUM_WIDTH-1:0] ROUND = {{(SUM_WIDTH-1){1'b0}}, 1'b1} << (SHIFT - 1);
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire [PAIR_BUS-1:0] sum_s2;
  input wire [PAIR_BUS-1:0] diff_s2;
  output reg [B_BUS-1:0] b_s4;

  function [B_WIDTH-1:0] fit;
    input [HIGH_WIDTH-1:0] value;
    begin
      fit = {B_WIDTH{value[HIGH_WIDTH-1]}};
      fit[HIGH_WIDTH-1:0] = value;
    end
  endfunction

  // ==========================================================================
  // One subfilter per order, even orders on pair sums, odd on differences
  // ==========================================================================
  // Stage 3 registers the products in two groups, taken alternately from the
  // centre pair outwards, so that the two largest coefficients of every
  // order fall into different groups. Stage 4 adds the groups and the
  // rounding constant.
  genvar order;
  genvar term;
  genvar group;
  generate
    for (order = 0; order <= FARROW_ORDER; order = order + 1) begin : g_order
      wire [PAIR_BUS-1:0] pairs = (order % 2 == 0) ? sum_s2 : diff_s2;
      wire [PAIRS*SUM_WIDTH-1:0] product;
      wire [GROUPS*SUM_WIDTH-1:0] group_s3;
      reg signed [SUM_WIDTH-1:0] total;
      wire [SHIFT-1:0] total_unused;
      wire [HIGH_WIDTH-1:0] total_high;
      integer index;

      // Constant products, reduced to shifts and adds by synthesis
      for (term = 0; term < PAIRS; term = term + 1) begin : g_term
        localparam signed [FARROW_COEF_WIDTH-1:0] COEF =
            FARROW_COEF[(order*FARROW_TAPS+term)*FARROW_COEF_WIDTH+:FARROW_COEF_WIDTH];

        wire signed [PAIR_WIDTH-1:0] sample = pairs[term*PAIR_WIDTH+:PAIR_WIDTH];
        wire signed [ SUM_WIDTH-1:0] scaled = COEF * sample;

        assign product[term*SUM_WIDTH+:SUM_WIDTH] = scaled;
      end

      // Stage 3: group g holds the pairs at an even (g = 0) or odd (g = 1)
      // distance from the centre pair
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        reg signed [SUM_WIDTH-1:0] partial;
        reg signed [SUM_WIDTH-1:0] partial_s3;
        integer pair;

        always @* begin
          partial = {SUM_WIDTH{1'b0}};
          for (pair = 0; pair < PAIRS; pair = pair + 1) begin
            if ((PAIRS - 1 - pair) % GROUPS == group) begin
              partial = partial + $signed(product[pair*SUM_WIDTH+:SUM_WIDTH]);
            end
          end
        end

        always @(posedge clk) partial_s3 <= partial;

        assign group_s3[group*SUM_WIDTH+:SUM_WIDTH] = partial_s3;
      end

      // Stage 4: total and rounding shift
      always @* begin
        total = ROUND;
        for (index = 0; index < GROUPS; index = index + 1) begin
          total = total + $signed(group_s3[index*SUM_WIDTH+:SUM_WIDTH]);
        end
      end

      assign {total_high, total_unused} = total;

      always @(posedge clk) b_s4[order*B_WIDTH+:B_WIDTH] <= fit(total_high);
    end
  endgenerate

endmodule
