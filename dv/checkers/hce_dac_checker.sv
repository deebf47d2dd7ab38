// ============================================================================
// hce_dac_checker.sv  Assertions at one DAC output of either top
// ============================================================================

module hce_dac_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] dac_i,
    input logic [63:0] dac_q
);

  `include "hce_params.vh"

  localparam int CountLimit = HCE_LATENCY + 3;

  // --------------------------------------------------------------------------
  // Clocks since rst_n rose
  // --------------------------------------------------------------------------
  // Sampled at E(x) the count is x + 2, so a DAC word seen at a count up to
  // HCE_LATENCY + 2 was launched before E(L).
  logic [7:0] since_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_release <= '0;
    end else if (since_release < 8'(CountLimit)) begin
      since_release <= since_release + 8'd1;
    end
  end

  // Skip the first edge after time zero, as the AXI checker does
  logic powered = 1'b0;

  always_ff @(posedge clk) begin
    powered <= 1'b1;
  end

  logic dac_launched;

  assign dac_launched = rst_n && since_release > 8'(HCE_LATENCY + 2);

  // --------------------------------------------------------------------------
  // Output words
  // --------------------------------------------------------------------------
  a_dac_zero_before_latency :
  assert property (@(posedge clk) powered && !dac_launched |-> dac_i == '0 && dac_q == '0)
  else $error("%m: DAC word launched before E(L) is not zero");

  a_dac_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({dac_i, dac_q}))
  else $error("%m: DAC word unknown");

endmodule
