// ============================================================================
// hce_tap_steps.v  Rate multiples and step sums of the delay accumulator
// ============================================================================

module hce_tap_steps (
    clk,
    rst_n,
    pend_valid,
    pend_load_rate,
    pend_rate,
    commit,
    rate_negative,
    run_step,
    commit_steps,
    after_steps,
    lead_steps,
    pair_steps,
    after_lane_steps,
    restart_steps
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STEP_WIDTH = HCE_RATE_WIDTH + HCE_LANE_BITS;
  localparam SW = HCE_RATE_WIDTH + 4;
  localparam PAIR_COUNT = 10;
  localparam RESTART_COUNT = 2 * HCE_LANES;

  input wire clk;
  input wire rst_n;
  input wire pend_valid;
  input wire pend_load_rate;
  input wire [HCE_RATE_WIDTH-1:0] pend_rate;
  input wire commit;
  output wire rate_negative;
  output wire [SW-1:0] run_step;
  output wire [HCE_LANES*SW-1:0] commit_steps;
  output wire [HCE_LANES*SW-1:0] after_steps;
  output wire [3*SW-1:0] lead_steps;
  output wire [PAIR_COUNT*SW-1:0] pair_steps;
  output wire [HCE_LANES*HCE_LANES*SW-1:0] after_lane_steps;
  output wire [RESTART_COUNT*SW-1:0] restart_steps;

  // --------------------------------------------------------------------------
  // Rate multiples
  // --------------------------------------------------------------------------
  function [STEP_WIDTH-1:0] times1;
    input [HCE_RATE_WIDTH-1:0] rate;
    begin
      times1 = {{HCE_LANE_BITS{rate[HCE_RATE_WIDTH-1]}}, rate};
    end
  endfunction

  function [STEP_WIDTH-1:0] times2;
    input [HCE_RATE_WIDTH-1:0] rate;
    begin
      times2 = {rate[HCE_RATE_WIDTH-1], rate, 1'b0};
    end
  endfunction

  function [STEP_WIDTH-1:0] times4;
    input [HCE_RATE_WIDTH-1:0] rate;
    begin
      times4 = {rate, 2'b00};
    end
  endfunction

  function [SW-1:0] times8;
    input [HCE_RATE_WIDTH-1:0] rate;
    begin
      times8 = {rate[HCE_RATE_WIDTH-1], rate, 3'b000};
    end
  endfunction

  function [SW-1:0] widen;
    input [STEP_WIDTH-1:0] step;
    begin
      widen = {{(SW - STEP_WIDTH) {step[STEP_WIDTH-1]}}, step};
    end
  endfunction

  // ==========================================================================
  // Rate state
  // ==========================================================================
  // The old rate R and its multiples up to 11 R change only at commits. The
  // next rate R' is captured while the record is pending, which is stable
  // for eight clocks before the commit pulse, so the sums below settle in
  // time.
  reg [HCE_RATE_WIDTH-1:0] rate_q;
  reg [    STEP_WIDTH-1:0] rate3_q;
  reg [            SW-1:0] rate5_q;
  reg [            SW-1:0] rate6_q;
  reg [            SW-1:0] rate7_q;
  reg [            SW-1:0] rate9_q;
  reg [            SW-1:0] rate10_q;
  reg [            SW-1:0] rate11_q;
  reg [HCE_RATE_WIDTH-1:0] next_rate_q;

  always @(posedge clk) begin
    if (pend_valid) begin
      next_rate_q <= pend_load_rate ? pend_rate : rate_q;
    end
  end

  wire [STEP_WIDTH-1:0] rate_x1 = times1(rate_q);
  wire [STEP_WIDTH-1:0] rate_x4 = times4(rate_q);
  wire [STEP_WIDTH-1:0] next_x1 = times1(next_rate_q);
  wire [STEP_WIDTH-1:0] next_x2 = times2(next_rate_q);
  wire [STEP_WIDTH-1:0] next_x4 = times4(next_rate_q);
  wire [        SW-1:0] next_x8 = times8(next_rate_q);

  wire [        SW-1:0] rate_wide1 = widen(rate_x1);
  wire [        SW-1:0] rate_wide3 = widen(rate3_q);
  wire [        SW-1:0] rate_wide4 = widen(rate_x4);
  wire [        SW-1:0] next_wide1 = widen(next_x1);
  wire [        SW-1:0] next_wide2 = widen(next_x2);
  wire [        SW-1:0] next_wide4 = widen(next_x4);

  // ==========================================================================
  // Step sums
  // ==========================================================================
  // The loop and the lane sums advance from A(c - 1), so a commit at lane j
  // adds V(j) and the clock after it P(j). Lane k of a commit clock adds
  // 4 R + j R + (k - j) R', and lane k of the clock after it W(j, k). Every
  // sum takes two clocks, and none is more than two sums deep.
  wire [        SW-1:0] next_rate3_q;
  wire [        SW-1:0] next_rate5_q;
  wire [        SW-1:0] next_rate6_q;
  wire [        SW-1:0] next_rate7_q;
  wire [        SW-1:0] next_rate9_q;
  wire [        SW-1:0] next_rate10_q;
  wire [        SW-1:0] next_rate11_q;
  wire [        SW-1:0] step_1_1_q;
  wire [        SW-1:0] step_1_3_q;
  wire [        SW-1:0] step_3_1_q;
  wire [        SW-1:0] commit_step_0_q;
  wire [        SW-1:0] commit_step_1_q;
  wire [        SW-1:0] commit_step_2_q;
  wire [        SW-1:0] commit_step_3_q;
  wire [        SW-1:0] after_step_1_q;
  wire [        SW-1:0] after_step_3_q;
  wire [        SW-1:0] pair_step_0_1_q;
  wire [        SW-1:0] pair_step_0_2_q;
  wire [        SW-1:0] pair_step_0_3_q;
  wire [        SW-1:0] pair_step_1_2_q;
  wire [        SW-1:0] pair_step_1_3_q;
  wire [        SW-1:0] pair_step_2_3_q;
  wire [        SW-1:0] after_lane_step_0_1_q;
  wire [        SW-1:0] after_lane_step_0_2_q;
  wire [        SW-1:0] after_lane_step_0_3_q;
  wire [        SW-1:0] after_lane_step_1_1_q;
  wire [        SW-1:0] after_lane_step_1_2_q;
  wire [        SW-1:0] after_lane_step_1_3_q;
  wire [        SW-1:0] after_lane_step_2_1_q;
  wire [        SW-1:0] after_lane_step_2_2_q;
  wire [        SW-1:0] after_lane_step_2_3_q;
  wire [        SW-1:0] after_lane_step_3_1_q;
  wire [        SW-1:0] after_lane_step_3_2_q;
  wire [        SW-1:0] after_lane_step_3_3_q;

  // Multiples of R'
  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_next_rate3 (
      .clk      (clk),
      .add_a    (next_wide1),
      .add_b    (next_wide2),
      .add_sum_q(next_rate3_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_next_rate5 (
      .clk      (clk),
      .add_a    (next_wide4),
      .add_b    (next_wide1),
      .add_sum_q(next_rate5_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_next_rate6 (
      .clk      (clk),
      .add_a    (next_wide4),
      .add_b    (next_wide2),
      .add_sum_q(next_rate6_q)
  );

  // 7 R' is 8 R' + 1 - (R' + 1), the low bit of 8 R' being free
  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_next_rate7 (
      .clk      (clk),
      .add_a    (next_x8 | {{(SW - 1) {1'b0}}, 1'b1}),
      .add_b    (~next_wide1),
      .add_sum_q(next_rate7_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_next_rate9 (
      .clk      (clk),
      .add_a    (next_x8),
      .add_b    (next_wide1),
      .add_sum_q(next_rate9_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_next_rate10 (
      .clk      (clk),
      .add_a    (next_x8),
      .add_b    (next_wide2),
      .add_sum_q(next_rate10_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_next_rate11 (
      .clk      (clk),
      .add_a    (next_x8),
      .add_b    (next_rate3_q),
      .add_sum_q(next_rate11_q)
  );

  // Partial steps
  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_step_1_1 (
      .clk      (clk),
      .add_a    (rate_wide1),
      .add_b    (next_wide1),
      .add_sum_q(step_1_1_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_step_1_3 (
      .clk      (clk),
      .add_a    (rate_wide1),
      .add_b    (next_rate3_q),
      .add_sum_q(step_1_3_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_step_3_1 (
      .clk      (clk),
      .add_a    (rate_wide3),
      .add_b    (next_wide1),
      .add_sum_q(step_3_1_q)
  );

  // V(j) = (4 + j) R + (4 - j) R'
  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_commit_step_0 (
      .clk      (clk),
      .add_a    (rate_wide4),
      .add_b    (next_wide4),
      .add_sum_q(commit_step_0_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_commit_step_1 (
      .clk      (clk),
      .add_a    (rate5_q),
      .add_b    (next_rate3_q),
      .add_sum_q(commit_step_1_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_commit_step_2 (
      .clk      (clk),
      .add_a    (rate6_q),
      .add_b    (next_wide2),
      .add_sum_q(commit_step_2_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_commit_step_3 (
      .clk      (clk),
      .add_a    (rate7_q),
      .add_b    (next_wide1),
      .add_sum_q(commit_step_3_q)
  );

  // P(j) = j R + (8 - j) R'
  // P(0) is 8 R' and P(2) is twice R + 3 R', so neither takes a sum
  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_after_step_1 (
      .clk      (clk),
      .add_a    (step_1_1_q),
      .add_b    (next_rate6_q),
      .add_sum_q(after_step_1_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_after_step_3 (
      .clk      (clk),
      .add_a    (step_3_1_q),
      .add_b    (next_wide4),
      .add_sum_q(after_step_3_q)
  );

  // New lanes (j, k) of a commit clock, 4 R + j R + (k - j) R'
  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_pair_step_0_1 (
      .clk      (clk),
      .add_a    (rate_wide4),
      .add_b    (next_wide1),
      .add_sum_q(pair_step_0_1_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_pair_step_0_2 (
      .clk      (clk),
      .add_a    (rate_wide4),
      .add_b    (next_wide2),
      .add_sum_q(pair_step_0_2_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_pair_step_0_3 (
      .clk      (clk),
      .add_a    (rate_wide4),
      .add_b    (next_rate3_q),
      .add_sum_q(pair_step_0_3_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_pair_step_1_2 (
      .clk      (clk),
      .add_a    (rate5_q),
      .add_b    (next_wide1),
      .add_sum_q(pair_step_1_2_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_pair_step_1_3 (
      .clk      (clk),
      .add_a    (rate5_q),
      .add_b    (next_wide2),
      .add_sum_q(pair_step_1_3_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_pair_step_2_3 (
      .clk      (clk),
      .add_a    (rate6_q),
      .add_b    (next_wide1),
      .add_sum_q(pair_step_2_3_q)
  );

  // W(j, k) = 4 R + j R + (4 - j + k) R', where W(j, 0) is V(j)
  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_after_lane_step_0_1 (
      .clk      (clk),
      .add_a    (rate_wide4),
      .add_b    (next_rate5_q),
      .add_sum_q(after_lane_step_0_1_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_after_lane_step_0_2 (
      .clk      (clk),
      .add_a    (rate_wide4),
      .add_b    (next_rate6_q),
      .add_sum_q(after_lane_step_0_2_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_after_lane_step_0_3 (
      .clk      (clk),
      .add_a    (rate_wide4),
      .add_b    (next_rate7_q),
      .add_sum_q(after_lane_step_0_3_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_after_lane_step_1_1 (
      .clk      (clk),
      .add_a    (rate5_q),
      .add_b    (next_wide4),
      .add_sum_q(after_lane_step_1_1_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_after_lane_step_1_2 (
      .clk      (clk),
      .add_a    (rate5_q),
      .add_b    (next_rate5_q),
      .add_sum_q(after_lane_step_1_2_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_after_lane_step_1_3 (
      .clk      (clk),
      .add_a    (rate5_q),
      .add_b    (next_rate6_q),
      .add_sum_q(after_lane_step_1_3_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_after_lane_step_2_1 (
      .clk      (clk),
      .add_a    (rate6_q),
      .add_b    (next_rate3_q),
      .add_sum_q(after_lane_step_2_1_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_after_lane_step_2_2 (
      .clk      (clk),
      .add_a    (rate6_q),
      .add_b    (next_wide4),
      .add_sum_q(after_lane_step_2_2_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_after_lane_step_2_3 (
      .clk      (clk),
      .add_a    (rate6_q),
      .add_b    (next_rate5_q),
      .add_sum_q(after_lane_step_2_3_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_after_lane_step_3_1 (
      .clk      (clk),
      .add_a    (rate7_q),
      .add_b    (next_wide2),
      .add_sum_q(after_lane_step_3_1_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_after_lane_step_3_2 (
      .clk      (clk),
      .add_a    (rate7_q),
      .add_b    (next_rate3_q),
      .add_sum_q(after_lane_step_3_2_q)
  );

  hce_tap_split_add #(
      .WIDTH(SW)
  ) u_after_lane_step_3_3 (
      .clk      (clk),
      .add_a    (rate7_q),
      .add_b    (next_wide4),
      .add_sum_q(after_lane_step_3_3_q)
  );

  wire [SW-1:0] after_step_2 = {step_1_3_q[SW-2:0], 1'b0};
  wire unused_step_top = step_1_3_q[SW-1];

  // ==========================================================================
  // Steps by use
  // ==========================================================================
  assign rate_negative = rate_q[HCE_RATE_WIDTH-1];
  assign run_step = times8(rate_q);
  assign commit_steps = {commit_step_3_q, commit_step_2_q, commit_step_1_q, commit_step_0_q};
  assign after_steps = {after_step_3_q, after_step_2, after_step_1_q, next_x8};

  // 9 R, 10 R and 11 R predict the clamps of A(c + 1) + j R
  assign lead_steps = {rate11_q, rate10_q, rate9_q};

  // Pairs (j, k) in the order (0, 0) (0, 1) (0, 2) (0, 3) (1, 1) (1, 2)
  // (1, 3) (2, 2) (2, 3) (3, 3), where (k, k) is the old lane step (4 + k) R
  assign pair_steps = {
    rate7_q,
    pair_step_2_3_q,
    rate6_q,
    pair_step_1_3_q,
    pair_step_1_2_q,
    rate5_q,
    pair_step_0_3_q,
    pair_step_0_2_q,
    pair_step_0_1_q,
    rate_wide4
  };

  // W(j, k) grouped by lane k, each group by commit lane j
  assign after_lane_steps = {
    after_lane_step_3_3_q,
    after_lane_step_2_3_q,
    after_lane_step_1_3_q,
    after_lane_step_0_3_q,
    after_lane_step_3_2_q,
    after_lane_step_2_2_q,
    after_lane_step_1_2_q,
    after_lane_step_0_2_q,
    after_lane_step_3_1_q,
    after_lane_step_2_1_q,
    after_lane_step_1_1_q,
    after_lane_step_0_1_q,
    commit_steps
  };

  // d R' for d = 1 to 8
  assign restart_steps = {
    next_x8,
    next_rate7_q,
    next_rate6_q,
    next_rate5_q,
    next_wide4,
    next_rate3_q,
    next_wide2,
    next_wide1
  };

  // ==========================================================================
  // Rate update at a commit
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q   <= {HCE_RATE_WIDTH{1'b0}};
      rate3_q  <= {STEP_WIDTH{1'b0}};
      rate5_q  <= {SW{1'b0}};
      rate6_q  <= {SW{1'b0}};
      rate7_q  <= {SW{1'b0}};
      rate9_q  <= {SW{1'b0}};
      rate10_q <= {SW{1'b0}};
      rate11_q <= {SW{1'b0}};
    end else if (commit) begin
      rate_q   <= next_rate_q;
      rate3_q  <= next_rate3_q[STEP_WIDTH-1:0];
      rate5_q  <= next_rate5_q;
      rate6_q  <= next_rate6_q;
      rate7_q  <= next_rate7_q;
      rate9_q  <= next_rate9_q;
      rate10_q <= next_rate10_q;
      rate11_q <= next_rate11_q;
    end
  end

endmodule
