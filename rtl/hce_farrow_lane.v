// ============================================================================
// hce_farrow_lane.v  One interpolated lane of every input, I and Q
// ============================================================================

module hce_farrow_lane #(
    parameter INPUTS = 1
) (
    clk,
    block,
    block_prev,
    sel_early,
    offset,
    mu,
    y
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "hce_farrow_coef.vh"

  // ==========================================================================
  // Sizes and stages
  // ==========================================================================
  // verilog_format: off
  localparam PAIR_BUS = (FARROW_TAPS / 2) * FARROW_PREADD_WIDTH;
  localparam B_BUS    = (FARROW_ORDER + 1) * FARROW_B_WIDTH;
  localparam U_WIDTH  = FARROW_FRAC_WIDTH;
  localparam U_BUS    = FARROW_ORDER * U_WIDTH;
  localparam STAGE_B  = 4;
  localparam STAGE_Y  = STAGE_B + 2 * FARROW_ORDER;
  localparam ELEMENT  = 2 * HCE_INTERP_WIDTH;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire [INPUTS*HCE_BLOCK_WIDTH-1:0] block;
  input wire [INPUTS*HCE_BLOCK_WIDTH-1:0] block_prev;
  input wire sel_early;
  input wire [HCE_OFFSET_SEL_WIDTH-1:0] offset;
  input wire [U_WIDTH-1:0] mu;
  output wire [INPUTS*ELEMENT-1:0] y;

  // ==========================================================================
  // Budget check
  // ==========================================================================
  // The lane has no padding, so a budget that differs from its stages must
  // fail elaboration rather than shift the samples against the coefficients.
  generate
    if (HCE_LAT_FARROW != STAGE_Y) begin : g_budget_mismatch
      hce_farrow_lane_latency_mismatch u_latency_mismatch ();
    end
  endgenerate

  // ==========================================================================
  // Centered fraction, one chain for every input
  // ==========================================================================
  // u = mu - 32768 as a signed value is mu with its top bit inverted. The
  // chain register at each Horner step drives the I and Q products of input
  // 0, and every further input takes its own copy there, because each bit of
  // u gates a whole row of partial products in every multiply it serves. The
  // copies carry the keep attribute, or synthesis joins them to the chain.
  reg     [     U_WIDTH-1:0] u_q     [1:STAGE_Y-2];
  wire    [INPUTS*U_BUS-1:0] u_steps;
  integer                    stage;

  always @(posedge clk) begin
    u_q[1] <= {~mu[U_WIDTH-1], mu[U_WIDTH-2:0]};
    for (stage = 2; stage <= STAGE_Y - 2; stage = stage + 1) u_q[stage] <= u_q[stage-1];
  end

  genvar step;
  genvar input_index;
  generate
    for (step = 0; step < FARROW_ORDER; step = step + 1) begin : g_u
      localparam TAP = STAGE_B + 2 * step;

      assign u_steps[step*U_WIDTH+:U_WIDTH] = u_q[TAP];

      for (input_index = 1; input_index < INPUTS; input_index = input_index + 1) begin : g_copy
        (* keep *) reg [U_WIDTH-1:0] u_copy_q;

        always @(posedge clk) u_copy_q <= u_q[TAP-1];

        assign u_steps[(input_index*FARROW_ORDER+step)*U_WIDTH+:U_WIDTH] = u_copy_q;
      end
    end
  endgenerate

  // ==========================================================================
  // Datapath of each input
  // ==========================================================================
  // The select arrives a clock ahead of the blocks. Each input registers its
  // own copy, so that no register drives more than one block mux, and the
  // keep attribute stops synthesis from joining the copies again.
  generate
    for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin : g_input

      // Block select copy
      (* keep *) reg sel_copy;

      always @(posedge clk) sel_copy <= sel_early;

      // Window and pair sums, stages 1 and 2
      wire [PAIR_BUS-1:0] sum_i_s2;
      wire [PAIR_BUS-1:0] diff_i_s2;
      wire [PAIR_BUS-1:0] sum_q_s2;
      wire [PAIR_BUS-1:0] diff_q_s2;

      hce_farrow_window u_window (
          .clk       (clk),
          .block     (block[input_index*HCE_BLOCK_WIDTH+:HCE_BLOCK_WIDTH]),
          .block_prev(block_prev[input_index*HCE_BLOCK_WIDTH+:HCE_BLOCK_WIDTH]),
          .sel       (sel_copy),
          .offset    (offset),
          .sum_i_s2  (sum_i_s2),
          .diff_i_s2 (diff_i_s2),
          .sum_q_s2  (sum_q_s2),
          .diff_q_s2 (diff_q_s2)
      );

      // Subfilters, stages 3 and 4
      wire [B_BUS-1:0] b_i_s4;
      wire [B_BUS-1:0] b_q_s4;

      hce_farrow_subfilter u_subfilter_i (
          .clk    (clk),
          .sum_s2 (sum_i_s2),
          .diff_s2(diff_i_s2),
          .b_s4   (b_i_s4)
      );

      hce_farrow_subfilter u_subfilter_q (
          .clk    (clk),
          .sum_s2 (sum_q_s2),
          .diff_s2(diff_q_s2),
          .b_s4   (b_q_s4)
      );

      // Horner, stages 5 to STAGE_Y
      wire [HCE_INTERP_WIDTH-1:0] y_i;
      wire [HCE_INTERP_WIDTH-1:0] y_q;

      hce_farrow_horner u_horner_i (
          .clk    (clk),
          .b_s4   (b_i_s4),
          .u_steps(u_steps[input_index*U_BUS+:U_BUS]),
          .y      (y_i)
      );

      hce_farrow_horner u_horner_q (
          .clk    (clk),
          .b_s4   (b_q_s4),
          .u_steps(u_steps[input_index*U_BUS+:U_BUS]),
          .y      (y_q)
      );

      assign y[input_index*ELEMENT+:ELEMENT] = {y_q, y_i};
    end
  endgenerate

endmodule
