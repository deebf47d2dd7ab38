// ============================================================================
// hce_cir_detect_power.v  Two-clock I squared plus Q squared
// ============================================================================

module hce_cir_detect_power (
    clk,
    scaled_i,
    scaled_q,
    power_q
);

  `include "hce_cir_params.vh"

  // verilog_format: off
  localparam WIDTH     = HCE_CIR_SCALED_WIDTH;      // 18
  localparam MAG       = WIDTH - 1;                 // 17 bits below the sign
  localparam P_WIDTH   = HCE_CIR_POWER_WIDTH;       // 36
  localparam SQ_ROWS   = MAG + 1;                   // 18 rows per square
  localparam ROWS      = 2 * SQ_ROWS + 1;           // both squares and the constant
  // Each square carries -(2^35 - 2^18) from its complemented sign row, so the
  // two together need 2^37 - 2^19, which is 2^19 modulo 2^36.
  localparam [P_WIDTH-1:0] SIGN_FIX = {{(P_WIDTH - 20) {1'b0}}, 1'b1, 19'd0};
  // verilog_format: on

  input wire clk;
  input wire [WIDTH-1:0] scaled_i;
  input wire [WIDTH-1:0] scaled_q;
  output reg [P_WIDTH-1:0] power_q;

  // Rows of v^2 for an 18-bit two's complement v, folded about the diagonal:
  // v_j at 2^(2j), v_j v_k at 2^(j+k+1) for j < k < 17, v_17 at 2^34, and the
  // cross terms of the sign bit as a complemented row at 2^18.
  function [SQ_ROWS*P_WIDTH-1:0] square_rows;
    input [WIDTH-1:0] value;
    integer j;
    integer k;
    reg [P_WIDTH-1:0] row;
    begin
      square_rows = {SQ_ROWS * P_WIDTH{1'b0}};
      for (j = 0; j < MAG; j = j + 1) begin
        row = {P_WIDTH{1'b0}};
        row[2*j] = value[j];
        for (k = j + 1; k < MAG; k = k + 1) begin
          row[j+k+1] = value[j] & value[k];
        end
        if (j == MAG - 1) row[2*MAG] = value[MAG];
        square_rows[j*P_WIDTH+:P_WIDTH] = row;
      end
      row = {P_WIDTH{1'b0}};
      for (j = 0; j < MAG; j = j + 1) begin
        row[j+MAG+1] = ~(value[MAG] & value[j]);
      end
      square_rows[MAG*P_WIDTH+:P_WIDTH] = row;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // First clock: rows and carry-save reduction
  // ---------------------------------------------------------------------------
  wire [ROWS*P_WIDTH-1:0] rows = {SIGN_FIX, square_rows(scaled_q), square_rows(scaled_i)};
  wire [2*P_WIDTH-1:0] pair;

  hce_csa #(
      .WIDTH     (P_WIDTH),
      .INPUTS    (ROWS),
      .OUTPUTS   (2),
      .END_AROUND(0)
  ) u_csa (
      .terms(rows),
      .sums (pair)
  );

  reg [2*P_WIDTH-1:0] pair_q;

  always @(posedge clk) begin
    pair_q <= pair;
  end

  // ---------------------------------------------------------------------------
  // Second clock: carry-propagate add
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    power_q <= pair_q[0+:P_WIDTH] + pair_q[P_WIDTH+:P_WIDTH];
  end

endmodule
