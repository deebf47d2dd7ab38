// ============================================================================
// hce_pnr_farrow_lane.v  One two-input Farrow lane, for layout
// ============================================================================

// The Duplex bank runs both directions through each lane, so the lane is
// laid out with two inputs.
module hce_pnr_farrow_lane (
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

  localparam INPUTS = 2;
  localparam ELEMENT = 2 * HCE_INTERP_WIDTH;

  input wire clk;
  input wire [INPUTS*HCE_BLOCK_WIDTH-1:0] block;
  input wire [INPUTS*HCE_BLOCK_WIDTH-1:0] block_prev;
  input wire sel_early;
  input wire [HCE_OFFSET_SEL_WIDTH-1:0] offset;
  input wire [HCE_MU_WIDTH-1:0] mu;
  output wire [INPUTS*ELEMENT-1:0] y;

  hce_farrow_lane #(
      .INPUTS(INPUTS)
  ) u_lane (
      .clk       (clk),
      .block     (block),
      .block_prev(block_prev),
      .sel_early (sel_early),
      .offset    (offset),
      .mu        (mu),
      .y         (y)
  );

endmodule
