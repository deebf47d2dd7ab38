// ============================================================================
// hce_farrow_bank.v  Farrow interpolators of one output
// ============================================================================

module hce_farrow_bank (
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
  input wire [HCE_TAPS*HCE_BLOCK_WIDTH-1:0] mem_block;
  input wire [HCE_TAPS*HCE_BLOCK_WIDTH-1:0] mem_block_prev;
  input wire [LANES-1:0] tc_sel;
  input wire [LANES*HCE_OFFSET_SEL_WIDTH-1:0] tc_offset;
  input wire [LANES*HCE_MU_WIDTH-1:0] tc_mu;
  output wire [LANES*ELEMENT-1:0] fb_y;

  // ==========================================================================
  // Lanes, tap-major
  // ==========================================================================
  genvar tap;
  genvar lane;
  generate
    for (tap = 0; tap < HCE_TAPS; tap = tap + 1) begin : g_tap
      for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane
        localparam INDEX = tap * HCE_LANES + lane;

        hce_farrow_lane u_lane (
            .clk       (clk),
            .block     (mem_block[tap*HCE_BLOCK_WIDTH+:HCE_BLOCK_WIDTH]),
            .block_prev(mem_block_prev[tap*HCE_BLOCK_WIDTH+:HCE_BLOCK_WIDTH]),
            .sel       (tc_sel[INDEX]),
            .offset    (tc_offset[INDEX*HCE_OFFSET_SEL_WIDTH+:HCE_OFFSET_SEL_WIDTH]),
            .mu        (tc_mu[INDEX*HCE_MU_WIDTH+:HCE_MU_WIDTH]),
            .y         (fb_y[INDEX*ELEMENT+:ELEMENT])
        );
      end
    end
  endgenerate

endmodule
