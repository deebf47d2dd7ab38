// ============================================================================
// hce_farrow_horner.v  Horner evaluation in the centered fraction
// ============================================================================

module hce_farrow_horner (
    clk,
    b_s4,
    u_steps,
    y
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "hce_farrow_coef.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // verilog_format: off
  localparam B_WIDTH       = FARROW_B_WIDTH;
  localparam H_WIDTH       = FARROW_H_WIDTH;
  localparam U_WIDTH       = FARROW_FRAC_WIDTH;
  localparam PRODUCT_WIDTH = FARROW_PRODUCT_WIDTH;
  localparam ROUND_BIT     = U_WIDTH - 1;
  localparam KEEP_WIDTH    = PRODUCT_WIDTH - ROUND_BIT;
  localparam SCALED_WIDTH  = KEEP_WIDTH - 1;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire [(FARROW_ORDER+1)*B_WIDTH-1:0] b_s4;
  input wire [FARROW_ORDER*U_WIDTH-1:0] u_steps;
  output wire [HCE_INTERP_WIDTH-1:0] y;

  function [H_WIDTH-1:0] widen_b;
    input [B_WIDTH-1:0] value;
    begin
      widen_b = {H_WIDTH{value[B_WIDTH-1]}};
      widen_b[B_WIDTH-1:0] = value;
    end
  endfunction

  function [H_WIDTH-1:0] widen_scaled;
    input [SCALED_WIDTH-1:0] value;
    begin
      widen_scaled = {H_WIDTH{value[SCALED_WIDTH-1]}};
      widen_scaled[SCALED_WIDTH-1:0] = value;
    end
  endfunction

  // ==========================================================================
  // Steps of two clocks, h = rnd(h * u, 16) + b(m) for m = M - 1 down to 0
  // ==========================================================================
  wire [(FARROW_ORDER+1)*H_WIDTH-1:0] h;

  assign h[H_WIDTH-1:0] = widen_b(b_s4[FARROW_ORDER*B_WIDTH+:B_WIDTH]);

  genvar step;
  generate
    for (step = 0; step < FARROW_ORDER; step = step + 1) begin : g_step
      localparam TERM = FARROW_ORDER - 1 - step;

      wire signed [      H_WIDTH-1:0] h_in = h[step*H_WIDTH+:H_WIDTH];
      wire signed [      U_WIDTH-1:0] u = u_steps[step*U_WIDTH+:U_WIDTH];
      wire signed [PRODUCT_WIDTH-1:0] product = h_in * u;
      wire        [   KEEP_WIDTH-1:0] product_high;
      wire        [    ROUND_BIT-1:0] product_unused;
      wire        [      B_WIDTH-1:0] b_late;
      reg         [   KEEP_WIDTH-1:0] product_q;
      reg signed  [      H_WIDTH-1:0] h_q;
      wire signed [      H_WIDTH-1:0] scaled = widen_scaled(product_q[KEEP_WIDTH-1:1]);
      wire signed [      H_WIDTH-1:0] carry = {{(H_WIDTH - 1) {1'b0}}, product_q[0]};
      wire signed [      H_WIDTH-1:0] b_wide = widen_b(b_late);

      // Product bit 15 is kept as the rounding carry of rnd(h * u, 16)
      assign {product_high, product_unused} = product;

      always @(posedge clk) product_q <= product_high;

      hce_farrow_delay #(
          .WIDTH(B_WIDTH),
          .DEPTH(2 * step + 1)
      ) u_b_delay (
          .clk     (clk),
          .data_in (b_s4[TERM*B_WIDTH+:B_WIDTH]),
          .data_out(b_late)
      );

      always @(posedge clk) h_q <= scaled + carry + b_wide;

      assign h[(step+1)*H_WIDTH+:H_WIDTH] = h_q;
    end
  endgenerate

  assign y = h[FARROW_ORDER*H_WIDTH+:HCE_INTERP_WIDTH];

endmodule
