// ============================================================================
// hce_comb_sat_count.v  Saturating count of saturated samples
// ============================================================================

module hce_comb_sat_count (
    clk,
    rst_n,
    clear,
    flags,
    count
);

  `include "hce_params.vh"

  localparam STEP_WIDTH = HCE_LANE_BITS + 1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [HCE_LANES-1:0] flags;
  output reg [HCE_SAT_COUNT_WIDTH-1:0] count;

  // ---------------------------------------------------------------------------
  // Flags in this clock
  // ---------------------------------------------------------------------------
  reg [STEP_WIDTH-1:0] step;
  integer lane;

  always @(*) begin
    step = {STEP_WIDTH{1'b0}};
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin
      step = step + {{(STEP_WIDTH - 1) {1'b0}}, flags[lane]};
    end
  end

  // ---------------------------------------------------------------------------
  // Counter
  // ---------------------------------------------------------------------------
  // A carry out of the add pins the count at all ones, so the count never
  // wraps. A clear in the same clock wins and drops that clock's flags.
  wire [HCE_SAT_COUNT_WIDTH:0] count_next = {1'b0, count} + {
    {(HCE_SAT_COUNT_WIDTH + 1 - STEP_WIDTH) {1'b0}}, step
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {HCE_SAT_COUNT_WIDTH{1'b0}};
    end else if (clear) begin
      count <= {HCE_SAT_COUNT_WIDTH{1'b0}};
    end else if (count_next[HCE_SAT_COUNT_WIDTH]) begin
      count <= {HCE_SAT_COUNT_WIDTH{1'b1}};
    end else begin
      count <= count_next[HCE_SAT_COUNT_WIDTH-1:0];
    end
  end

endmodule
