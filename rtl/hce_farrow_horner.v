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
  localparam B_WIDTH     = FARROW_B_WIDTH;
  localparam H_WIDTH     = FARROW_H_WIDTH;
  localparam U_WIDTH     = FARROW_FRAC_WIDTH;
  localparam LOW_WIDTH   = U_WIDTH / 2;
  localparam HIGH_WIDTH  = U_WIDTH - LOW_WIDTH;
  localparam PART_WIDTH  = H_WIDTH + HIGH_WIDTH;
  localparam TOP_WIDTH   = PART_WIDTH - LOW_WIDTH - HIGH_WIDTH;
  localparam CARRY_WIDTH = 2;
  localparam [HIGH_WIDTH+CARRY_WIDTH-1:0] ROUND = 1 << (HIGH_WIDTH - 1);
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

  function [H_WIDTH-1:0] widen_top;
    input [TOP_WIDTH-1:0] value;
    begin
      widen_top = {H_WIDTH{value[TOP_WIDTH-1]}};
      widen_top[TOP_WIDTH-1:0] = value;
    end
  endfunction

  // ==========================================================================
  // Steps of two clocks, h = rnd(h * u, 16) + b(m) for m = M - 1 down to 0
  // ==========================================================================
  // The product h * u is taken as two narrow parts split at fraction bit 8,
  // P = h * u[15:8] and L = h * u[7:0]. Then
  // rnd(h * u, 16) = P[25:8] + L[25:16] + floor((P[7:0] + L[15:8] + 2^7) / 2^8),
  // because the low 8 bits of L never carry into bit 16. The first clock
  // registers the two upper fields and the 2-bit carry of the low ones, which
  // settle early, and the second adds them to b(m).
  wire [(FARROW_ORDER+1)*H_WIDTH-1:0] h;

  assign h[H_WIDTH-1:0] = widen_b(b_s4[FARROW_ORDER*B_WIDTH+:B_WIDTH]);

  genvar step;
  generate
    for (step = 0; step < FARROW_ORDER; step = step + 1) begin : g_step
      localparam TERM = FARROW_ORDER - 1 - step;

      // Partial products and the carry of their low fields
      wire signed [H_WIDTH-1:0] h_in = h[step*H_WIDTH+:H_WIDTH];
      wire [U_WIDTH-1:0] u = u_steps[step*U_WIDTH+:U_WIDTH];
      wire signed [HIGH_WIDTH-1:0] u_high = u[U_WIDTH-1:LOW_WIDTH];
      wire signed [LOW_WIDTH:0] u_low = {1'b0, u[LOW_WIDTH-1:0]};
      wire signed [PART_WIDTH-1:0] part_high = h_in * u_high;
      wire signed [PART_WIDTH-1:0] part_low = h_in * u_low;
      wire [H_WIDTH-1:0] high_top = part_high[PART_WIDTH-1:HIGH_WIDTH];
      wire [HIGH_WIDTH-1:0] high_bottom = part_high[HIGH_WIDTH-1:0];
      wire [TOP_WIDTH-1:0] low_top = part_low[PART_WIDTH-1:PART_WIDTH-TOP_WIDTH];
      wire [HIGH_WIDTH-1:0] low_middle = part_low[LOW_WIDTH+HIGH_WIDTH-1:LOW_WIDTH];
      wire [LOW_WIDTH-1:0] low_unused = part_low[LOW_WIDTH-1:0];
      wire [HIGH_WIDTH+CARRY_WIDTH-1:0] carry_sum =
          {{CARRY_WIDTH{1'b0}}, high_bottom} + {{CARRY_WIDTH{1'b0}}, low_middle} + ROUND;
      wire [CARRY_WIDTH-1:0] carry;
      wire [HIGH_WIDTH-1:0] carry_unused;
      reg [H_WIDTH-1:0] high_q;
      reg [TOP_WIDTH-1:0] low_q;
      reg [CARRY_WIDTH-1:0] carry_q;

      assign {carry, carry_unused} = carry_sum;

      always @(posedge clk) begin
        high_q  <= high_top;
        low_q   <= low_top;
        carry_q <= carry;
      end

      // Sum with the next subfilter output
      wire [B_WIDTH-1:0] b_late;
      reg  [H_WIDTH-1:0] h_q;

      hce_farrow_delay #(
          .WIDTH(B_WIDTH),
          .DEPTH(2 * step + 1)
      ) u_b_delay (
          .clk     (clk),
          .data_in (b_s4[TERM*B_WIDTH+:B_WIDTH]),
          .data_out(b_late)
      );

      always @(posedge clk) begin
        h_q <= high_q + widen_top(low_q) + {{(H_WIDTH - CARRY_WIDTH) {1'b0}}, carry_q} +
            widen_b(b_late);
      end

      assign h[(step+1)*H_WIDTH+:H_WIDTH] = h_q;
    end
  endgenerate

  assign y = h[FARROW_ORDER*H_WIDTH+:HCE_INTERP_WIDTH];

endmodule
