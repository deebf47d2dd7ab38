// ============================================================================
// hce_farrow_window.v  Window select and symmetric pre-add
// ============================================================================

module hce_farrow_window (
    clk,
    block,
    block_prev,
    sel,
    offset,
    sum_i_s2,
    diff_i_s2,
    sum_q_s2,
    diff_q_s2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "hce_farrow_coef.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // verilog_format: off
  localparam PAIRS          = FARROW_TAPS / 2;
  localparam PAIR_WIDTH     = FARROW_PREADD_WIDTH;
  localparam PAIR_BUS       = PAIRS * PAIR_WIDTH;
  localparam FINE_BITS      = 2;
  localparam COARSE_SAMPLES = FARROW_TAPS + (1 << FINE_BITS) - 1;
  localparam COARSE_WIDTH   = COARSE_SAMPLES * HCE_SAMPLE_WIDTH;
  localparam WINDOW_WIDTH   = FARROW_TAPS * HCE_SAMPLE_WIDTH;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire [HCE_BLOCK_WIDTH-1:0] block;
  input wire [HCE_BLOCK_WIDTH-1:0] block_prev;
  input wire sel;
  input wire [HCE_OFFSET_SEL_WIDTH-1:0] offset;
  output reg [PAIR_BUS-1:0] sum_i_s2;
  output reg [PAIR_BUS-1:0] diff_i_s2;
  output reg [PAIR_BUS-1:0] sum_q_s2;
  output reg [PAIR_BUS-1:0] diff_q_s2;

  function [PAIR_WIDTH-1:0] widen;
    input [HCE_ADC_WIDTH-1:0] sample;
    begin
      widen = {PAIR_WIDTH{sample[HCE_ADC_WIDTH-1]}};
      widen[HCE_ADC_WIDTH-1:0] = sample;
    end
  endfunction

  // ==========================================================================
  // Stage 1: block select, shift by offset[5:2]
  // ==========================================================================
  reg     [HCE_BLOCK_WIDTH-1:0] coarse;
  reg     [   COARSE_WIDTH-1:0] window_s1;
  reg     [      FINE_BITS-1:0] fine_s1;
  integer                       level;

  always @* begin
    coarse = sel ? block_prev : block;
    for (level = HCE_OFFSET_SEL_WIDTH - 1; level >= FINE_BITS; level = level - 1) begin
      if (offset[level]) coarse = coarse >> (HCE_SAMPLE_WIDTH << level);
    end
  end

  always @(posedge clk) begin
    window_s1 <= coarse[COARSE_WIDTH-1:0];
    fine_s1   <= offset[FINE_BITS-1:0];
  end

  // ==========================================================================
  // Stage 2: shift by offset[1:0], pair sums and differences
  // ==========================================================================
  reg  [COARSE_WIDTH-1:0] fine;
  wire [WINDOW_WIDTH-1:0] window;

  always @* begin
    fine = window_s1;
    for (level = FINE_BITS - 1; level >= 0; level = level - 1) begin
      if (fine_s1[level]) fine = fine >> (HCE_SAMPLE_WIDTH << level);
    end
  end

  assign window = fine[WINDOW_WIDTH-1:0];

  // w(p) sits at window position W - 1 - p, its partner w(W - 1 - p) at p
  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam NEAR = (FARROW_TAPS - 1 - pair) * HCE_SAMPLE_WIDTH;
      localparam FAR = pair * HCE_SAMPLE_WIDTH;

      wire signed [PAIR_WIDTH-1:0] near_i = widen(window[NEAR+:HCE_ADC_WIDTH]);
      wire signed [PAIR_WIDTH-1:0] near_q = widen(window[NEAR+HCE_ADC_WIDTH+:HCE_ADC_WIDTH]);
      wire signed [PAIR_WIDTH-1:0] far_i = widen(window[FAR+:HCE_ADC_WIDTH]);
      wire signed [PAIR_WIDTH-1:0] far_q = widen(window[FAR+HCE_ADC_WIDTH+:HCE_ADC_WIDTH]);

      always @(posedge clk) begin
        sum_i_s2[pair*PAIR_WIDTH+:PAIR_WIDTH]  <= near_i + far_i;
        diff_i_s2[pair*PAIR_WIDTH+:PAIR_WIDTH] <= near_i - far_i;
        sum_q_s2[pair*PAIR_WIDTH+:PAIR_WIDTH]  <= near_q + far_q;
        diff_q_s2[pair*PAIR_WIDTH+:PAIR_WIDTH] <= near_q - far_q;
      end
    end
  endgenerate

endmodule
