// ============================================================================
// hce_tap_dsum.v  Delay plus signed step, clamped to range
// ============================================================================

module hce_tap_dsum (
    base,
    step,
    sum,
    over,
    under
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter STEP_WIDTH = HCE_RATE_WIDTH + HCE_LANE_BITS;
  localparam HIGH_WIDTH = HCE_DELAY_WIDTH - STEP_WIDTH;

  input wire [HCE_DELAY_WIDTH-1:0] base;
  input wire [STEP_WIDTH-1:0] step;
  output wire [HCE_DELAY_WIDTH-1:0] sum;
  output wire over;
  output wire under;

  // Low part
  wire [STEP_WIDTH:0] low_sum = {1'b0, base[STEP_WIDTH-1:0]} + {1'b0, step};
  wire carry = low_sum[STEP_WIDTH];
  wire negative = step[STEP_WIDTH-1];

  // High part, carry selected
  wire [HIGH_WIDTH-1:0] high = base[HCE_DELAY_WIDTH-1:STEP_WIDTH];
  wire [HIGH_WIDTH-1:0] high_inc = high + 1'b1;
  wire [HIGH_WIDTH-1:0] high_dec = high - 1'b1;
  wire up = carry & ~negative;
  wire down = ~carry & negative;
  wire [HIGH_WIDTH-1:0] high_sum = up ? high_inc : (down ? high_dec : high);

  // Clamp
  assign over = up & (&high);
  assign under = down & ~(|high);
  assign sum   = over ? {HCE_DELAY_WIDTH{1'b1}} :
                 (under ? {HCE_DELAY_WIDTH{1'b0}} : {high_sum, low_sum[STEP_WIDTH-1:0]});

endmodule
