// ============================================================================
// hce_farrow_bank.v  Farrow interpolators of one or two inputs
// ============================================================================

module hce_farrow_bank #(
    parameter INPUTS = 1
) (
    clk,
    rst_n,
    mem_block,
    mem_block_prev,
    tc_sel,
    tc_offset,
    tc_mu,
    fb_y
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam ELEMENT = 2 * HCE_INTERP_WIDTH;
  localparam LANES   = HCE_TAPS * HCE_LANES;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  // Only the bound checker reads the reset, as every register is datapath
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rst_n;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [INPUTS*HCE_TAPS*HCE_BLOCK_WIDTH-1:0] mem_block;
  input wire [INPUTS*HCE_TAPS*HCE_BLOCK_WIDTH-1:0] mem_block_prev;
  input wire [LANES-1:0] tc_sel;
  input wire [LANES*HCE_OFFSET_SEL_WIDTH-1:0] tc_offset;
  input wire [LANES*HCE_MU_WIDTH-1:0] tc_mu;
  output wire [INPUTS*LANES*ELEMENT-1:0] fb_y;

  // ==========================================================================
  // Lanes, tap-major, each serving every input
  // ==========================================================================
  // Inputs that share the select, offset and fraction (the two directions of
  // the Duplex build) share one lane and its fraction chain. Input i keeps
  // the layout of a single-input bank at offset i in mem_block and fb_y.
  genvar tap;
  genvar lane;
  genvar input_index;
  generate
    for (tap = 0; tap < HCE_TAPS; tap = tap + 1) begin : g_tap
      for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane
        localparam INDEX = tap * HCE_LANES + lane;

        wire [INPUTS*HCE_BLOCK_WIDTH-1:0] block;
        wire [INPUTS*HCE_BLOCK_WIDTH-1:0] block_prev;
        wire [        INPUTS*ELEMENT-1:0] y;

        for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin : g_input
          localparam SOURCE = input_index * HCE_TAPS + tap;

          assign block[input_index*HCE_BLOCK_WIDTH+:HCE_BLOCK_WIDTH] =
              mem_block[SOURCE*HCE_BLOCK_WIDTH+:HCE_BLOCK_WIDTH];
          assign block_prev[input_index*HCE_BLOCK_WIDTH+:HCE_BLOCK_WIDTH] =
              mem_block_prev[SOURCE*HCE_BLOCK_WIDTH+:HCE_BLOCK_WIDTH];
          assign fb_y[(input_index*LANES+INDEX)*ELEMENT+:ELEMENT] = y[input_index*ELEMENT+:ELEMENT];
        end

        hce_farrow_lane #(
            .INPUTS(INPUTS)
        ) u_lane (
            .clk       (clk),
            .block     (block),
            .block_prev(block_prev),
            .sel_early (tc_sel[INDEX]),
            .offset    (tc_offset[INDEX*HCE_OFFSET_SEL_WIDTH+:HCE_OFFSET_SEL_WIDTH]),
            .mu        (tc_mu[INDEX*HCE_MU_WIDTH+:HCE_MU_WIDTH]),
            .y         (y)
        );
      end
    end
  endgenerate

endmodule
