// ============================================================================
// hce_noise_product.v  Signed by unsigned product in carry-save form
// ============================================================================

module hce_noise_product #(
    parameter A_WIDTH = 16,
    parameter B_WIDTH = 16,
    parameter WIDTH   = 33,
    parameter OUTPUTS = 2
) (
    a,
    b,
    sums
);

  localparam ROWS = B_WIDTH + 1;

  // Each row holds its top bit complemented, and one constant row takes off
  // the 2^(A_WIDTH - 1) that this adds per row, modulo 2^WIDTH. The rows then
  // need no sign extension.
  localparam [WIDTH-1:0] SIGN_FIX = {WIDTH{1'b0}} -
      ({{(WIDTH - B_WIDTH) {1'b0}}, {B_WIDTH{1'b1}}} << (A_WIDTH - 1));

  input wire [A_WIDTH-1:0] a;
  input wire [B_WIDTH-1:0] b;
  output wire [OUTPUTS*WIDTH-1:0] sums;

  // ==========================================================================
  // Rows
  // ==========================================================================
  wire [ROWS*WIDTH-1:0] rows;

  genvar row;
  generate
    for (row = 0; row < B_WIDTH; row = row + 1) begin : g_row
      wire [A_WIDTH-1:0] bits = {
        ~(a[A_WIDTH-1] & b[row]), a[A_WIDTH-2:0] & {(A_WIDTH - 1) {b[row]}}
      };

      assign rows[row*WIDTH+:WIDTH] = {{(WIDTH - A_WIDTH) {1'b0}}, bits} << row;
    end
  endgenerate

  assign rows[B_WIDTH*WIDTH+:WIDTH] = SIGN_FIX;

  // ==========================================================================
  // Reduction
  // ==========================================================================
  hce_csa #(
      .WIDTH     (WIDTH),
      .INPUTS    (ROWS),
      .OUTPUTS   (OUTPUTS),
      .END_AROUND(0)
  ) u_csa (
      .terms(rows),
      .sums (sums)
  );

endmodule
