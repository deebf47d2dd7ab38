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
  localparam DIGITS      = FARROW_COEF_WIDTH + 1;
  localparam CODE_BASE   = 2 * DIGITS;
  localparam ROWS        = 2;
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
  // Canonical signed digits of the table
  // ==========================================================================
  // Constant functions, run during elaboration only
  /* verilator coverage_off */
  function integer coef_value;
    input integer table_order;
    input integer index;
    reg signed [FARROW_COEF_WIDTH-1:0] field;
    begin
      field = FARROW_COEF[(table_order*FARROW_TAPS+index)*FARROW_COEF_WIDTH+:FARROW_COEF_WIDTH];
      coef_value = {{(32 - FARROW_COEF_WIDTH) {field[FARROW_COEF_WIDTH-1]}}, field};
    end
  endfunction

  // Digit -1, 0 or +1 of the value at a power of two
  function integer csd_digit;
    input integer value;
    input integer position;
    integer rest;
    integer level;
    begin
      rest = value;
      csd_digit = 0;
      for (level = 0; level <= position; level = level + 1) begin
        if ((rest & 1) == 0) csd_digit = 0;
        else if ((rest & 3) == 1) csd_digit = 1;
        else csd_digit = -1;
        rest = (rest - csd_digit) >>> 1;
      end
    end
  endfunction

  function integer term_count;
    input integer table_order;
    integer pair;
    integer position;
    begin
      term_count = 0;
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin
        for (position = 0; position < DIGITS; position = position + 1) begin
          if (csd_digit(coef_value(table_order, pair), position) != 0) term_count = term_count + 1;
        end
      end
    end
  endfunction

  // Term n of an order as pair * CODE_BASE + 2 * position + negative
  function integer term_code;
    input integer table_order;
    input integer term_index;
    integer pair;
    integer position;
    integer digit;
    integer count;
    begin
      term_code = 0;
      count = 0;
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin
        for (position = 0; position < DIGITS; position = position + 1) begin
          digit = csd_digit(coef_value(table_order, pair), position);
          if (digit != 0) begin
            if (count == term_index)
              term_code = pair * CODE_BASE + 2 * position + ((digit < 0) ? 1 : 0);
            count = count + 1;
          end
        end
      end
    end
  endfunction

  // Rounding constant plus the offsets of the terms, modulo 2^SUM_WIDTH
  function [SUM_WIDTH-1:0] term_offset;
    input integer table_order;
    integer pair;
    integer position;
    integer digit;
    reg [SUM_WIDTH-1:0] one;
    begin
      one = 1;
      term_offset = one << (SHIFT - 1);
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin
        for (position = 0; position < DIGITS; position = position + 1) begin
          digit = csd_digit(coef_value(table_order, pair), position);
          if (digit != 0) term_offset = term_offset - (one << (PAIR_WIDTH - 1 + position));
          if (digit < 0) term_offset = term_offset + (one << position);
        end
      end
    end
  endfunction
  /* verilator coverage_on */

  // ==========================================================================
  // One subfilter per order, even orders on pair sums, odd on differences
  // ==========================================================================
  // Every nonzero digit of a coefficient adds the pair, shifted, with its
  // sign bit inverted, so that the term holds no sign extension. A digit -1
  // adds the complement instead. The offsets that this leaves and the
  // rounding constant are one more term. Stage 3 reduces the terms to two
  // rows in carry-save form, and stage 4 adds the rows.
  genvar order;
  genvar term;
  generate
    for (order = 0; order <= FARROW_ORDER; order = order + 1) begin : g_order
      localparam TERMS = term_count(order);
      localparam [SUM_WIDTH-1:0] OFFSET = term_offset(order);

      // Pairs with a zero coefficient are left unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAIR_BUS-1:0] pairs = (order % 2 == 0) ? sum_s2 : diff_s2;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [(TERMS+1)*SUM_WIDTH-1:0] terms;
      wire [ROWS*SUM_WIDTH-1:0] rows;
      reg [SUM_WIDTH-1:0] sum_s3;
      reg [SUM_WIDTH-1:0] carry_s3;
      wire [SUM_WIDTH-1:0] total;
      wire [SHIFT-1:0] total_unused;
      wire [HIGH_WIDTH-1:0] total_high;

      // Shifted pairs
      for (term = 0; term < TERMS; term = term + 1) begin : g_term
        localparam CODE = term_code(order, term);
        localparam PAIR = CODE / CODE_BASE;
        localparam POSITION = (CODE % CODE_BASE) / 2;
        localparam NEGATIVE = CODE % 2;

        wire [PAIR_WIDTH-1:0] sample = pairs[PAIR*PAIR_WIDTH+:PAIR_WIDTH];
        wire [PAIR_WIDTH-1:0] field;
        wire [ SUM_WIDTH-1:0] wide = {{(SUM_WIDTH - PAIR_WIDTH) {1'b0}}, field};

        if (NEGATIVE != 0) begin : g_minus
          assign field = {sample[PAIR_WIDTH-1], ~sample[PAIR_WIDTH-2:0]};
        end else begin : g_plus
          assign field = {~sample[PAIR_WIDTH-1], sample[PAIR_WIDTH-2:0]};
        end

        assign terms[term*SUM_WIDTH+:SUM_WIDTH] = wide << POSITION;
      end

      assign terms[TERMS*SUM_WIDTH+:SUM_WIDTH] = OFFSET;

      // Stage 3: carry-save rows
      hce_csa #(
          .WIDTH     (SUM_WIDTH),
          .INPUTS    (TERMS + 1),
          .OUTPUTS   (ROWS),
          .END_AROUND(0)
      ) u_terms (
          .terms(terms),
          .sums (rows)
      );

      always @(posedge clk) begin
        sum_s3   <= rows[0+:SUM_WIDTH];
        carry_s3 <= rows[SUM_WIDTH+:SUM_WIDTH];
      end

      // Stage 4: row sum and rounding shift
      assign total = sum_s3 + carry_s3;
      assign {total_high, total_unused} = total;

      always @(posedge clk) b_s4[order*B_WIDTH+:B_WIDTH] <= fit(total_high);
    end
  endgenerate

endmodule
