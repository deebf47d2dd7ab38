// ============================================================================
// hce_noise_lcg_step.v  Four-stage affine step modulo 2^64
// ============================================================================

module hce_noise_lcg_step #(
    parameter [63:0] MULT = 64'd1,
    parameter [63:0] ADD  = 64'd0
) (
    clk,
    load,
    load_value,
    state
);

  // verilog_format: off
  localparam WIDTH      = 64;
  localparam LOW        = 22;
  localparam MID        = 21;
  localparam HIGH       = WIDTH - LOW - MID;
  localparam DIGITS     = ones_below(naf_plus(MULT) | naf_minus(MULT), WIDTH);
  localparam TERMS      = DIGITS + 1;
  localparam NEGATIVES  = ones_below(naf_minus(MULT), WIDTH);
  // Each complemented term is one short of the negation
  localparam [WIDTH-1:0] CONSTANT = ADD + {{(WIDTH - 32) {1'b0}}, NEGATIVES[31:0]};
  // verilog_format: on

  input wire clk;
  input wire load;
  input wire [WIDTH-1:0] load_value;
  output reg [WIDTH-1:0] state;

  // Constant functions, run during elaboration only, so they are left out
  // of coverage
  /* verilator coverage_off */
  // Non-adjacent form of the multiplier, with digits of -1 in the minus mask.
  // A digit at 2^64 vanishes modulo 2^64.
  function [WIDTH-1:0] naf_plus;
    input [WIDTH-1:0] multiplier;
    reg [WIDTH+1:0] rest;
    integer position;
    begin
      rest = {2'b00, multiplier};
      naf_plus = {WIDTH{1'b0}};
      for (position = 0; position < WIDTH; position = position + 1) begin
        if (rest[0] && !rest[1]) begin
          naf_plus[position] = 1'b1;
          rest = rest - 1'b1;
        end else if (rest[0]) begin
          rest = rest + 1'b1;
        end
        rest = rest >> 1;
      end
    end
  endfunction

  function [WIDTH-1:0] naf_minus;
    input [WIDTH-1:0] multiplier;
    reg [WIDTH+1:0] rest;
    integer position;
    begin
      rest = {2'b00, multiplier};
      naf_minus = {WIDTH{1'b0}};
      for (position = 0; position < WIDTH; position = position + 1) begin
        if (rest[0] && rest[1]) begin
          naf_minus[position] = 1'b1;
          rest = rest + 1'b1;
        end else if (rest[0]) begin
          rest = rest - 1'b1;
        end
        rest = rest >> 1;
      end
    end
  endfunction

  function integer ones_below;
    input [WIDTH-1:0] mask;
    input integer limit;
    integer position;
    begin
      ones_below = 0;
      for (position = 0; position < limit; position = position + 1) begin
        ones_below = ones_below + mask[position];
      end
    end
  endfunction
  /* verilator coverage_on */

  // ==========================================================================
  // Stage 1: shifted terms to a carry-save pair
  // ==========================================================================
  // Each non-zero digit of the multiplier gives the state shifted by its
  // position, complemented for a digit of -1.
  localparam [WIDTH-1:0] PLUS = naf_plus(MULT);
  localparam [WIDTH-1:0] MINUS = naf_minus(MULT);

  wire [TERMS*WIDTH-1:0] terms;
  wire [2*WIDTH-1:0] pair;
  reg [2*WIDTH-1:0] pair_s1;

  genvar digit;
  generate
    for (digit = 0; digit < WIDTH; digit = digit + 1) begin : g_digit
      localparam INDEX = ones_below(PLUS | MINUS, digit);

      if (PLUS[digit]) begin : g_plus
        assign terms[INDEX*WIDTH+:WIDTH] = state << digit;
      end else if (MINUS[digit]) begin : g_minus
        assign terms[INDEX*WIDTH+:WIDTH] = ~(state << digit);
      end
    end
  endgenerate

  assign terms[DIGITS*WIDTH+:WIDTH] = CONSTANT;

  hce_csa #(
      .WIDTH     (WIDTH),
      .INPUTS    (TERMS),
      .OUTPUTS   (2),
      .END_AROUND(0)
  ) u_csa (
      .terms(terms),
      .sums (pair)
  );

  always @(posedge clk) begin
    pair_s1 <= pair;
  end

  // ==========================================================================
  // Stages 2 to 4: sum of the pair in three parts, low part first
  // ==========================================================================
  wire [WIDTH-1:0] pair_a = pair_s1[0+:WIDTH];
  wire [WIDTH-1:0] pair_b = pair_s1[WIDTH+:WIDTH];

  reg [LOW:0] low_s2;
  reg [WIDTH-LOW-1:0] upper_a_s2;
  reg [WIDTH-LOW-1:0] upper_b_s2;

  always @(posedge clk) begin
    low_s2     <= {1'b0, pair_a[LOW-1:0]} + {1'b0, pair_b[LOW-1:0]};
    upper_a_s2 <= pair_a[WIDTH-1:LOW];
    upper_b_s2 <= pair_b[WIDTH-1:LOW];
  end

  wire [MID:0] mid_sum = {1'b0, upper_a_s2[MID-1:0]} + {1'b0, upper_b_s2[MID-1:0]} +
      {{MID{1'b0}}, low_s2[LOW]};

  reg [LOW-1:0] low_s3;
  reg [MID:0] mid_s3;
  reg [HIGH-1:0] high_a_s3;
  reg [HIGH-1:0] high_b_s3;

  always @(posedge clk) begin
    low_s3    <= low_s2[LOW-1:0];
    mid_s3    <= mid_sum;
    high_a_s3 <= upper_a_s2[WIDTH-LOW-1:MID];
    high_b_s3 <= upper_b_s2[WIDTH-LOW-1:MID];
  end

  wire [HIGH-1:0] high_sum = high_a_s3 + high_b_s3 + {{(HIGH - 1) {1'b0}}, mid_s3[MID]};

  always @(posedge clk) begin
    state <= load ? load_value : {high_sum, mid_s3[MID-1:0], low_s3};
  end

endmodule
