// ============================================================================
// hce_pnr_comb_lane.v  One lane of the combiner, for layout
// ============================================================================

// The twelve tap products of one lane with their sums and scaling. The
// settings, saturation and counters of the combiner are not included.
module hce_pnr_comb_lane (
    clk,
    coef,
    sample,
    att,
    noise_round_i,
    noise_round_q,
    value_i,
    value_q
);

  `include "hce_params.vh"

  localparam TERM_WIDTH = HCE_COEF_WIDTH + HCE_INTERP_WIDTH + 1;
  localparam SUM_WIDTH = TERM_WIDTH + 3;
  localparam NOISE_ROUND_WIDTH = HCE_NOISE_WIDTH + 1;
  localparam VALUE_WIDTH = SUM_WIDTH + HCE_ATT_WIDTH + 1 - HCE_OUT_SHIFT;

  input wire clk;
  input wire [HCE_TAPS*2*HCE_COEF_WIDTH-1:0] coef;
  input wire [HCE_TAPS*2*HCE_INTERP_WIDTH-1:0] sample;
  input wire [HCE_ATT_WIDTH-1:0] att;
  input wire [NOISE_ROUND_WIDTH-1:0] noise_round_i;
  input wire [NOISE_ROUND_WIDTH-1:0] noise_round_q;
  output wire [VALUE_WIDTH-1:0] value_i;
  output wire [VALUE_WIDTH-1:0] value_q;

  wire [HCE_TAPS*TERM_WIDTH-1:0] term_i_s2;
  wire [HCE_TAPS*TERM_WIDTH-1:0] term_q_s2;

  genvar t;
  generate
    for (t = 0; t < HCE_TAPS; t = t + 1) begin : g_tap
      hce_comb_cmul u_cmul (
          .clk   (clk),
          .coef  (coef[t*2*HCE_COEF_WIDTH+:2*HCE_COEF_WIDTH]),
          .sample(sample[t*2*HCE_INTERP_WIDTH+:2*HCE_INTERP_WIDTH]),
          .term_i(term_i_s2[t*TERM_WIDTH+:TERM_WIDTH]),
          .term_q(term_q_s2[t*TERM_WIDTH+:TERM_WIDTH])
      );
    end
  endgenerate

  wire signed [SUM_WIDTH-1:0] sum_i_s6;
  wire signed [SUM_WIDTH-1:0] sum_q_s6;

  hce_comb_tree u_tree_i (
      .clk  (clk),
      .terms(term_i_s2),
      .sum  (sum_i_s6)
  );

  hce_comb_tree u_tree_q (
      .clk  (clk),
      .terms(term_q_s2),
      .sum  (sum_q_s6)
  );

  hce_comb_scale u_scale_i (
      .clk        (clk),
      .sum        (sum_i_s6),
      .att        (att),
      .noise_round(noise_round_i),
      .value      (value_i)
  );

  hce_comb_scale u_scale_q (
      .clk        (clk),
      .sum        (sum_q_s6),
      .att        (att),
      .noise_round(noise_round_q),
      .value      (value_q)
  );

endmodule
