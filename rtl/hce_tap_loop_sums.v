// ============================================================================
// hce_tap_loop_sums.v  Two-clock sums of the delay accumulator
// ============================================================================

module hce_tap_loop_sums #(
    parameter COUNT = 22,
    parameter LOW   = 24
) (
    clk,
    rst_n,
    delay_q,
    steps,
    sums,
    sums_out,
    far_middle_q,
    far_upper_q,
    far_upper_inc_q,
    far_upper_dec_q,
    far_upper_ones_q,
    far_upper_zero_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DW = HCE_DELAY_WIDTH;
  localparam SW = HCE_RATE_WIDTH + 4;
  localparam STEP_HIGH = SW - LOW;
  localparam UPPER_LSB = LOW + STEP_HIGH;
  localparam UPPER = DW - UPPER_LSB;

  input wire clk;
  input wire rst_n;
  input wire [DW-1:0] delay_q;
  input wire [COUNT*SW-1:0] steps;
  output wire [COUNT*DW-1:0] sums;
  output wire [COUNT-1:0] sums_out;
  output reg [STEP_HIGH-1:0] far_middle_q;
  output reg [UPPER-1:0] far_upper_q;
  output reg [UPPER-1:0] far_upper_inc_q;
  output reg [UPPER-1:0] far_upper_dec_q;
  output reg far_upper_ones_q;
  output reg far_upper_zero_q;

  // ==========================================================================
  // Shared parts of the base
  // ==========================================================================
  // The upper part of A(c - 1) is stepped by one either way in advance
  wire [STEP_HIGH-1:0] delay_middle = delay_q[UPPER_LSB-1:LOW];
  wire [UPPER-1:0] upper = delay_q[DW-1:UPPER_LSB];
  wire upper_ones = &upper;
  wire upper_zero = ~(|upper);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_middle_q     <= {STEP_HIGH{1'b0}};
      far_upper_q      <= {UPPER{1'b0}};
      far_upper_inc_q  <= {UPPER{1'b0}};
      far_upper_dec_q  <= {UPPER{1'b0}};
      far_upper_ones_q <= 1'b0;
      far_upper_zero_q <= 1'b1;
    end else begin
      far_middle_q     <= delay_middle;
      far_upper_q      <= upper;
      far_upper_inc_q  <= upper + 1'b1;
      far_upper_dec_q  <= upper - 1'b1;
      far_upper_ones_q <= upper_ones;
      far_upper_zero_q <= upper_zero;
    end
  end

  // ==========================================================================
  // Sums
  // ==========================================================================
  // The middle part and the step or clamp of the upper part are decided for
  // both low carries in the first clock, so that the second clock has no
  // adder on the loop and only selects by the registered carry. The first
  // clock is reset, so that the first sums after reset hold the accumulator
  // at zero.
  genvar s;
  generate
    for (s = 0; s < COUNT; s = s + 1) begin : g_far
      wire [SW-1:0] step = steps[s*SW+:SW];
      wire [LOW:0] low = {1'b0, delay_q[LOW-1:0]} + {1'b0, step[LOW-1:0]};
      reg [LOW-1:0] low_q;
      wire over;
      wire under;
      wire [DW-LOW-1:0] high_sum;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          low_q <= {LOW{1'b0}};
        end else begin
          low_q <= low[LOW-1:0];
        end
      end

      hce_tap_carry_pick #(
          .MIDDLE     (STEP_HIGH),
          .UPPER      (UPPER),
          .CHOICES    (1),
          .CHOICE_BITS(1),
          .RESET      (1)
      ) u_pick (
          .clk        (clk),
          .rst_n      (rst_n),
          .choice     (1'b0),
          .low_carry  (low[LOW]),
          .base_middle(delay_middle),
          .step_middle(step[SW-1:LOW]),
          .upper_ones (upper_ones),
          .upper_zero (upper_zero),
          .upper_q    (far_upper_q),
          .upper_inc_q(far_upper_inc_q),
          .upper_dec_q(far_upper_dec_q),
          .over       (over),
          .under      (under),
          .sum        (high_sum)
      );

      assign sums[s*DW+:DW] = {high_sum, over ? {LOW{1'b1}} : (under ? {LOW{1'b0}} : low_q)};
      assign sums_out[s] = over | under;
    end
  endgenerate

endmodule
