// ============================================================================
// hce_cir_detect_product.v  Three-clock unsigned product of a factor
// ============================================================================

module hce_cir_detect_product #(
    parameter VALUE_WIDTH  = 36,
    parameter FACTOR_WIDTH = 16
) (
    clk,
    value,
    factor,
    product_q
);

  // verilog_format: off
  localparam WIDTH = VALUE_WIDTH + FACTOR_WIDTH;
  localparam LOW   = WIDTH / 2;
  localparam HIGH  = WIDTH - LOW;
  // verilog_format: on

  input wire clk;
  input wire [VALUE_WIDTH-1:0] value;
  input wire [FACTOR_WIDTH-1:0] factor;
  output reg [WIDTH-1:0] product_q;

  // ---------------------------------------------------------------------------
  // First clock: one row per factor bit, carry-save reduction
  // ---------------------------------------------------------------------------
  wire [FACTOR_WIDTH*WIDTH-1:0] rows;

  genvar j;
  generate
    for (j = 0; j < FACTOR_WIDTH; j = j + 1) begin : g_row
      wire [WIDTH-1:0] row = {{FACTOR_WIDTH{1'b0}}, value & {VALUE_WIDTH{factor[j]}}};
      assign rows[j*WIDTH+:WIDTH] = row << j;
    end
  endgenerate

  wire [2*WIDTH-1:0] pair;

  hce_csa #(
      .WIDTH     (WIDTH),
      .INPUTS    (FACTOR_WIDTH),
      .OUTPUTS   (2),
      .END_AROUND(0)
  ) u_csa (
      .terms(rows),
      .sums (pair)
  );

  reg [2*WIDTH-1:0] pair_q;

  always @(posedge clk) begin
    pair_q <= pair;
  end

  // ---------------------------------------------------------------------------
  // Second and third clocks: low half with its carry, then the high half
  // ---------------------------------------------------------------------------
  wire [WIDTH-1:0] first = pair_q[0+:WIDTH];
  wire [WIDTH-1:0] second = pair_q[WIDTH+:WIDTH];

  reg [LOW:0] low_q;
  reg [HIGH-1:0] first_high_q;
  reg [HIGH-1:0] second_high_q;

  always @(posedge clk) begin
    low_q         <= {1'b0, first[LOW-1:0]} + {1'b0, second[LOW-1:0]};
    first_high_q  <= first[WIDTH-1:LOW];
    second_high_q <= second[WIDTH-1:LOW];
  end

  always @(posedge clk) begin
    product_q <= {first_high_q + second_high_q + {{(HIGH - 1) {1'b0}}, low_q[LOW]}, low_q[LOW-1:0]};
  end

endmodule
