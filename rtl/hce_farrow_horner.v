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
  localparam LOW_KEEP    = PART_WIDTH - LOW_WIDTH;
  localparam SHIFT       = U_WIDTH - LOW_WIDTH;
  localparam [PART_WIDTH-1:0] ROUND = {{(PART_WIDTH - 1) {1'b0}}, 1'b1} << (SHIFT - 1);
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

  function [PART_WIDTH-1:0] widen_low;
    input [LOW_KEEP-1:0] value;
    begin
      widen_low = {PART_WIDTH{value[LOW_KEEP-1]}};
      widen_low[LOW_KEEP-1:0] = value;
    end
  endfunction

  // ==========================================================================
  // Steps of two clocks, h = rnd(h * u, 16) + b(m) for m = M - 1 down to 0
  // ==========================================================================
  // The product h * u is taken as two narrow parts split at fraction bit 8,
  // registered, and summed in the next clock beside b(m) and the rounding
  // constant. With P = h * u[15:8] and L = h * u[7:0],
  // rnd(h * u, 16) = floor((P + floor(L / 2^8) + 2^7) / 2^8), because the
  // low 8 bits of L never carry into bit 16. Those bits are not registered.
  wire [(FARROW_ORDER+1)*H_WIDTH-1:0] h;

  assign h[H_WIDTH-1:0] = widen_b(b_s4[FARROW_ORDER*B_WIDTH+:B_WIDTH]);

  genvar step;
  generate
    for (step = 0; step < FARROW_ORDER; step = step + 1) begin : g_step
      localparam TERM = FARROW_ORDER - 1 - step;

      // Partial products
      wire signed [   H_WIDTH-1:0] h_in = h[step*H_WIDTH+:H_WIDTH];
      wire        [   U_WIDTH-1:0] u = u_steps[step*U_WIDTH+:U_WIDTH];
      wire signed [HIGH_WIDTH-1:0] u_high = u[U_WIDTH-1:LOW_WIDTH];
      wire signed [   LOW_WIDTH:0] u_low = {1'b0, u[LOW_WIDTH-1:0]};
      wire signed [PART_WIDTH-1:0] part_high = h_in * u_high;
      wire signed [PART_WIDTH-1:0] part_low = h_in * u_low;
      wire        [ LOW_WIDTH-1:0] part_low_unused;
      wire        [  LOW_KEEP-1:0] part_low_keep;
      reg         [PART_WIDTH-1:0] part_high_q;
      reg         [  LOW_KEEP-1:0] part_low_q;

      assign {part_low_keep, part_low_unused} = part_low;

      always @(posedge clk) begin
        part_high_q <= part_high;
        part_low_q  <= part_low_keep;
      end

      // Sum with the next subfilter output
      wire [   B_WIDTH-1:0] b_late;
      wire [PART_WIDTH-1:0] b_aligned = {widen_b(b_late), {SHIFT{1'b0}}} | ROUND;
      wire [PART_WIDTH-1:0] total = part_high_q + widen_low(part_low_q) + b_aligned;
      wire [     SHIFT-1:0] total_unused;
      wire [   H_WIDTH-1:0] total_high;
      reg  [   H_WIDTH-1:0] h_q;

      hce_farrow_delay #(
          .WIDTH(B_WIDTH),
          .DEPTH(2 * step + 1)
      ) u_b_delay (
          .clk     (clk),
          .data_in (b_s4[TERM*B_WIDTH+:B_WIDTH]),
          .data_out(b_late)
      );

      assign {total_high, total_unused} = total;

      always @(posedge clk) h_q <= total_high;

      assign h[(step+1)*H_WIDTH+:H_WIDTH] = h_q;
    end
  endgenerate

  assign y = h[FARROW_ORDER*H_WIDTH+:HCE_INTERP_WIDTH];

endmodule
