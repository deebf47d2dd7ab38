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
  localparam GROUP_PAIRS = (PAIRS + 1) / 2;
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
  genvar order;
  genvar term;
  generate
    for (order = 0; order <= FARROW_ORDER; order = order + 1) begin : g_order
      wire [PAIR_BUS-1:0] pairs = (order % 2 == 0) ? sum_s2 : diff_s2;
      wire [PAIRS*SUM_WIDTH-1:0] product;
      reg signed [SUM_WIDTH-1:0] outer;
      reg signed [SUM_WIDTH-1:0] inner;
      reg signed [SUM_WIDTH-1:0] outer_s3;
      reg signed [SUM_WIDTH-1:0] inner_s3;
      wire signed [SUM_WIDTH-1:0] total = outer_s3 + inner_s3;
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

      // Stage 3: outer and inner pairs apart, rounding constant with the outer
      always @* begin
        outer = ROUND;
        inner = {SUM_WIDTH{1'b0}};
        for (index = 0; index < PAIRS; index = index + 1) begin
          if (index < GROUP_PAIRS) outer = outer + $signed(product[index*SUM_WIDTH+:SUM_WIDTH]);
          else inner = inner + $signed(product[index*SUM_WIDTH+:SUM_WIDTH]);
        end
      end

      always @(posedge clk) begin
        outer_s3 <= outer;
        inner_s3 <= inner;
      end

      // Stage 4: total and rounding shift
      assign {total_high, total_unused} = total;

      always @(posedge clk) b_s4[order*B_WIDTH+:B_WIDTH] <= fit(total_high);
    end
  endgenerate

endmodule
