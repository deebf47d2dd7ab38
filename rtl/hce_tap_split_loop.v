// ============================================================================
// hce_tap_split_loop.v  Split-carry loop with load and its lane sums
// ============================================================================

module hce_tap_split_loop #(
    parameter WIDTH      = 32,
    parameter LOW        = 16,
    parameter PAIR_COUNT = 10
) (
    clk,
    rst_n,
    commit_early,
    commit_lane_early,
    load_early,
    run_step,
    commit_steps,
    load_values,
    pair_steps,
    pair_sums_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HIGH = WIDTH - LOW;

  input wire clk;
  input wire rst_n;
  input wire commit_early;
  input wire [HCE_LANE_BITS-1:0] commit_lane_early;
  input wire load_early;
  input wire [WIDTH-1:0] run_step;
  input wire [HCE_LANES*WIDTH-1:0] commit_steps;
  input wire [HCE_LANES*WIDTH-1:0] load_values;
  input wire [PAIR_COUNT*WIDTH-1:0] pair_steps;
  output reg [PAIR_COUNT*HIGH-1:0] pair_sums_q;

  // ==========================================================================
  // Loop
  // ==========================================================================
  // The value is held as two halves, and the high half runs a clock behind
  // the low half with its carry, so the loop never holds a whole carry chain.
  // The step and the load of the next clock are chosen a clock ahead from the
  // early copy of the commit, so the loop holds one sum and one choice.
  reg [LOW-1:0] value_low_q;
  reg [HIGH-1:0] value_high_q;
  reg [WIDTH-1:0] loop_step_q;
  reg loop_load_q;
  reg [WIDTH-1:0] loop_value_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_step_q <= {WIDTH{1'b0}};
      loop_load_q <= 1'b0;
    end else begin
      loop_step_q <= commit_early ? commit_steps[commit_lane_early*WIDTH+:WIDTH] : run_step;
      loop_load_q <= load_early;
    end
  end

  // Entry of the lanes left after the commit lane, every lane after lane 0.
  // load_values holds the load value advanced by d samples for d = 1 to 4.
  always @(posedge clk) begin
    case (commit_lane_early)
      2'd0:    loop_value_q <= load_values[(HCE_LANES-1)*WIDTH+:WIDTH];
      2'd1:    loop_value_q <= load_values[(HCE_LANES-2)*WIDTH+:WIDTH];
      2'd2:    loop_value_q <= load_values[(HCE_LANES-3)*WIDTH+:WIDTH];
      default: loop_value_q <= load_values[(HCE_LANES-4)*WIDTH+:WIDTH];
    endcase
  end

  wire [LOW:0] low_sum = {1'b0, value_low_q} + {1'b0, loop_step_q[LOW-1:0]};
  wire [LOW-1:0] low_next = loop_load_q ? loop_value_q[LOW-1:0] : low_sum[LOW-1:0];

  reg [HIGH-1:0] high_step_q;
  reg high_load_q;
  reg high_carry_q;
  reg [HIGH-1:0] high_value_q;

  wire [HIGH-1:0] high_next = high_load_q ? high_value_q :
      value_high_q + high_step_q + {{(HIGH - 1) {1'b0}}, high_carry_q};

  always @(posedge clk) begin
    high_value_q <= loop_value_q[WIDTH-1:LOW];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_low_q  <= {LOW{1'b0}};
      value_high_q <= {HIGH{1'b0}};
      high_step_q  <= {HIGH{1'b0}};
      high_load_q  <= 1'b0;
      high_carry_q <= 1'b0;
    end else begin
      value_low_q  <= low_next;
      value_high_q <= high_next;
      high_step_q  <= loop_step_q[WIDTH-1:LOW];
      high_load_q  <= loop_load_q;
      high_carry_q <= low_sum[LOW];
    end
  end

  // ==========================================================================
  // Lane sums
  // ==========================================================================
  // Each lane sum follows the loop, with the carry of its low half and the
  // high half of its step registered first. Only the high half is kept.
  reg [PAIR_COUNT-1:0] pair_carry_q;
  reg [PAIR_COUNT*HIGH-1:0] pair_step_q;

  genvar pair;
  generate
    for (pair = 0; pair < PAIR_COUNT; pair = pair + 1) begin : g_pair
      wire [WIDTH-1:0] step = pair_steps[pair*WIDTH+:WIDTH];
      wire [LOW:0] low = {1'b0, value_low_q} + {1'b0, step[LOW-1:0]};
      wire unused_low = &{1'b0, low[LOW-1:0]};
      wire [HIGH-1:0] high_carry = {{(HIGH - 1) {1'b0}}, pair_carry_q[pair]};

      always @(posedge clk) begin
        pair_carry_q[pair] <= low[LOW];
        pair_step_q[pair*HIGH+:HIGH] <= step[WIDTH-1:LOW];
        pair_sums_q[pair*HIGH+:HIGH] <= value_high_q + pair_step_q[pair*HIGH+:HIGH] + high_carry;
      end
    end
  endgenerate

endmodule
