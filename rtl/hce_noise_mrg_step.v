// ============================================================================
// hce_noise_mrg_step.v  Eight-stage five-term sum modulo 2^31 - 1
// ============================================================================

module hce_noise_mrg_step #(
    parameter [5*31-1:0] COEF = {{4{31'd0}}, 31'd1}
) (
    clk,
    load,
    load_value,
    history,
    value
);

  // verilog_format: off
  localparam TAPS       = 5;
  localparam WIDTH      = 31;
  localparam DIGITS     = WIDTH + 1;
  localparam HALF       = 16;
  localparam HIGH       = WIDTH - HALF;
  localparam TERMS      = digits_before(COEF, TAPS);
  localparam S2_VECTORS = 6;
  // verilog_format: on

  input wire clk;
  input wire load;
  input wire [WIDTH-1:0] load_value;
  input wire [TAPS*WIDTH-1:0] history;
  output reg [WIDTH-1:0] value;

  // Constant functions, run during elaboration only, so they are left out
  // of coverage
  /* verilator coverage_off */
  // Non-adjacent form of a coefficient, with digits of -1 in the minus mask
  function [DIGITS-1:0] naf_plus;
    input [WIDTH-1:0] coefficient;
    reg [DIGITS:0] rest;
    integer position;
    begin
      rest = {2'b00, coefficient};
      naf_plus = {DIGITS{1'b0}};
      for (position = 0; position < DIGITS; position = position + 1) begin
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

  function [DIGITS-1:0] naf_minus;
    input [WIDTH-1:0] coefficient;
    reg [DIGITS:0] rest;
    integer position;
    begin
      rest = {2'b00, coefficient};
      naf_minus = {DIGITS{1'b0}};
      for (position = 0; position < DIGITS; position = position + 1) begin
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
    input [DIGITS-1:0] mask;
    input integer limit;
    integer position;
    begin
      ones_below = 0;
      for (position = 0; position < limit; position = position + 1) begin
        ones_below = ones_below + mask[position];
      end
    end
  endfunction

  // Terms of the taps below a tap
  function integer digits_before;
    input [TAPS*WIDTH-1:0] coefficients;
    input integer tap_limit;
    integer tap_index;
    reg [WIDTH-1:0] coefficient;
    begin
      digits_before = 0;
      for (tap_index = 0; tap_index < tap_limit; tap_index = tap_index + 1) begin
        coefficient = coefficients[tap_index*WIDTH+:WIDTH];
        digits_before = digits_before + ones_below(naf_plus(coefficient), DIGITS) +
            ones_below(naf_minus(coefficient), DIGITS);
      end
    end
  endfunction
  /* verilator coverage_on */

  // ==========================================================================
  // Stage 1: history copy
  // ==========================================================================
  // Every lane keeps its own copy of the history, because the five ring
  // values feed the terms of all eight lanes.
  reg [TAPS*WIDTH-1:0] history_s1;

  always @(posedge clk) begin
    history_s1 <= history;
  end

  // ==========================================================================
  // Stage 2: terms and first carry-save levels
  // ==========================================================================
  // Modulo 2^31 - 1 a product with 2^k is a rotation by k mod 31 and a
  // negation is the complement, so each non-zero digit of a coefficient
  // gives one rotated, possibly complemented copy of the history value.
  wire [TERMS*WIDTH-1:0] terms;
  wire [S2_VECTORS*WIDTH-1:0] partial;
  reg [S2_VECTORS*WIDTH-1:0] partial_s2;

  genvar tap;
  genvar digit;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      localparam [DIGITS-1:0] PLUS = naf_plus(COEF[tap*WIDTH+:WIDTH]);
      localparam [DIGITS-1:0] MINUS = naf_minus(COEF[tap*WIDTH+:WIDTH]);
      localparam FIRST = digits_before(COEF, tap);

      // Only the rotations of this coefficient's digits are read
      wire [  WIDTH-1:0] x = history_s1[tap*WIDTH+:WIDTH];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*WIDTH-1:0] doubled = {x, x};
      /* verilator lint_on UNUSEDSIGNAL */

      for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
        localparam INDEX = FIRST + ones_below(PLUS | MINUS, digit);
        localparam ROTATE = digit % WIDTH;

        if (PLUS[digit]) begin : g_plus
          assign terms[INDEX*WIDTH+:WIDTH] = doubled[WIDTH-ROTATE+:WIDTH];
        end else if (MINUS[digit]) begin : g_minus
          assign terms[INDEX*WIDTH+:WIDTH] = ~doubled[WIDTH-ROTATE+:WIDTH];
        end
      end
    end
  endgenerate

  hce_csa #(
      .WIDTH     (WIDTH),
      .INPUTS    (TERMS),
      .OUTPUTS   (S2_VECTORS),
      .END_AROUND(1)
  ) u_csa_s2 (
      .terms(terms),
      .sums (partial)
  );

  always @(posedge clk) begin
    partial_s2 <= partial;
  end

  // ==========================================================================
  // Stage 3: carry-save pair
  // ==========================================================================
  wire [2*WIDTH-1:0] pair;
  reg  [2*WIDTH-1:0] pair_s3;

  hce_csa #(
      .WIDTH     (WIDTH),
      .INPUTS    (S2_VECTORS),
      .OUTPUTS   (2),
      .END_AROUND(1)
  ) u_csa_s3 (
      .terms(partial_s2),
      .sums (pair)
  );

  always @(posedge clk) begin
    pair_s3 <= pair;
  end

  // ==========================================================================
  // Stages 4 and 5: sum of the pair, low half first
  // ==========================================================================
  wire [WIDTH-1:0] pair_a = pair_s3[0+:WIDTH];
  wire [WIDTH-1:0] pair_b = pair_s3[WIDTH+:WIDTH];

  reg [HALF:0] low_s4;
  reg [HIGH-1:0] high_a_s4;
  reg [HIGH-1:0] high_b_s4;

  always @(posedge clk) begin
    low_s4    <= {1'b0, pair_a[HALF-1:0]} + {1'b0, pair_b[HALF-1:0]};
    high_a_s4 <= pair_a[WIDTH-1:HALF];
    high_b_s4 <= pair_b[WIDTH-1:HALF];
  end

  wire [ HIGH:0] high_sum = {1'b0, high_a_s4} + {1'b0, high_b_s4} + {{HIGH{1'b0}}, low_s4[HALF]};

  reg  [WIDTH:0] sum_s5;

  always @(posedge clk) begin
    sum_s5 <= {high_sum, low_s4[HALF-1:0]};
  end

  // ==========================================================================
  // Stages 6 and 7: end-around carry and canonical residue
  // ==========================================================================
  // The carry out of bit 30 is worth 1. The residue is the modulus itself
  // exactly when the sum is 2^31 - 1 without a carry or 2^31 - 2 with one,
  // and it is then replaced by zero.
  reg [HALF:0] wrap_low_s6;
  reg [HIGH-1:0] wrap_high_s6;
  reg wrap_zero_s6;

  always @(posedge clk) begin
    wrap_low_s6  <= {1'b0, sum_s5[HALF-1:0]} + {{HALF{1'b0}}, sum_s5[WIDTH]};
    wrap_high_s6 <= sum_s5[WIDTH-1:HALF];
    wrap_zero_s6 <= (&sum_s5[WIDTH-1:1]) & (sum_s5[0] ^ sum_s5[WIDTH]);
  end

  wire [ HIGH-1:0] wrap_high = wrap_high_s6 + {{(HIGH - 1) {1'b0}}, wrap_low_s6[HALF]};

  reg  [WIDTH-1:0] residue_s7;

  always @(posedge clk) begin
    residue_s7 <= wrap_zero_s6 ? {WIDTH{1'b0}} : {wrap_high, wrap_low_s6[HALF-1:0]};
  end

  // ==========================================================================
  // Stage 8: ring value
  // ==========================================================================
  always @(posedge clk) begin
    value <= load ? load_value : residue_s7;
  end

endmodule
