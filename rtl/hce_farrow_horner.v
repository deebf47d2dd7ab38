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
  localparam ROW_WIDTH   = H_WIDTH + U_WIDTH;
  localparam ROWS        = 2;
  localparam [ROW_WIDTH-1:0] ONE = 1;
  // verilog_format: on

  // Rounding 2^15 and the complement's 2^15, less the inverted sign bits
  // 2^17 to 2^31 and 2^33, modulo 2^34
  // verilog_format: off
  localparam [ROW_WIDTH-1:0] OFFSET = (ONE << U_WIDTH) + (ONE << (H_WIDTH - 1)) -
                                      (ONE << (ROW_WIDTH - 2)) - (ONE << (ROW_WIDTH - 1));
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

  // ==========================================================================
  // Steps of two clocks, h = rnd(h * u, 16) + b(m) for m = M - 1 down to 0
  // ==========================================================================
  // Partial product j is h * u[j] shifted by j, with its sign bit inverted so
  // that it needs no sign extension. The top one, of weight -2^15, is added
  // as its complement plus one. These offsets and the rounding constant
  // 2^15 are one more row. The first clock reduces the rows to two in
  // carry-save form, and the second adds them with b(m) at bit 16 and keeps
  // the upper 18 bits.
  wire [(FARROW_ORDER+1)*H_WIDTH-1:0] h;

  assign h[H_WIDTH-1:0] = widen_b(b_s4[FARROW_ORDER*B_WIDTH+:B_WIDTH]);

  genvar step;
  genvar position;
  generate
    for (step = 0; step < FARROW_ORDER; step = step + 1) begin : g_step
      localparam TERM = FARROW_ORDER - 1 - step;

      wire [H_WIDTH-1:0] h_in = h[step*H_WIDTH+:H_WIDTH];
      wire [U_WIDTH-1:0] u = u_steps[step*U_WIDTH+:U_WIDTH];
      wire [(U_WIDTH+1)*ROW_WIDTH-1:0] products;
      wire [ROWS*ROW_WIDTH-1:0] rows;
      reg [ROW_WIDTH-1:0] sum_q;
      reg [ROW_WIDTH-1:0] carry_q;

      // Partial products
      for (position = 0; position < U_WIDTH - 1; position = position + 1) begin : g_part
        wire [  H_WIDTH-1:0] gated = h_in & {H_WIDTH{u[position]}};
        wire [  H_WIDTH-1:0] field = {~gated[H_WIDTH-1], gated[H_WIDTH-2:0]};
        wire [ROW_WIDTH-1:0] wide = {{U_WIDTH{1'b0}}, field};

        assign products[position*ROW_WIDTH+:ROW_WIDTH] = wide << position;
      end

      wire [H_WIDTH-1:0] sign_gated = h_in & {H_WIDTH{u[U_WIDTH-1]}};
      wire [H_WIDTH:0] sign_field = {sign_gated[H_WIDTH-1], ~sign_gated};
      wire [ROW_WIDTH-1:0] sign_wide = {{(U_WIDTH - 1) {1'b0}}, sign_field};

      assign products[(U_WIDTH-1)*ROW_WIDTH+:ROW_WIDTH] = sign_wide << (U_WIDTH - 1);
      assign products[U_WIDTH*ROW_WIDTH+:ROW_WIDTH] = OFFSET;

      // First clock: carry-save rows
      hce_csa #(
          .WIDTH     (ROW_WIDTH),
          .INPUTS    (U_WIDTH + 1),
          .OUTPUTS   (ROWS),
          .END_AROUND(0)
      ) u_products (
          .terms(products),
          .sums (rows)
      );

      always @(posedge clk) begin
        sum_q   <= rows[0+:ROW_WIDTH];
        carry_q <= rows[ROW_WIDTH+:ROW_WIDTH];
      end

      // Second clock: sum with the next subfilter output
      wire [B_WIDTH-1:0] b_late;
      wire [ROW_WIDTH-1:0] b_row;
      wire [ROWS*ROW_WIDTH-1:0] step_rows;
      wire [ROW_WIDTH-1:0] total;
      wire [U_WIDTH-1:0] total_unused;
      wire [H_WIDTH-1:0] total_high;
      reg [H_WIDTH-1:0] h_q;

      hce_farrow_delay #(
          .WIDTH(B_WIDTH),
          .DEPTH(2 * step + 1)
      ) u_b_delay (
          .clk     (clk),
          .data_in (b_s4[TERM*B_WIDTH+:B_WIDTH]),
          .data_out(b_late)
      );

      assign b_row = {widen_b(b_late), {U_WIDTH{1'b0}}};

      hce_csa #(
          .WIDTH     (ROW_WIDTH),
          .INPUTS    (ROWS + 1),
          .OUTPUTS   (ROWS),
          .END_AROUND(0)
      ) u_step (
          .terms({b_row, carry_q, sum_q}),
          .sums (step_rows)
      );

      assign total = step_rows[0+:ROW_WIDTH] + step_rows[ROW_WIDTH+:ROW_WIDTH];
      assign {total_high, total_unused} = total;

      always @(posedge clk) h_q <= total_high;

      assign h[(step+1)*H_WIDTH+:H_WIDTH] = h_q;
    end
  endgenerate

  assign y = h[FARROW_ORDER*H_WIDTH+:HCE_INTERP_WIDTH];

endmodule
