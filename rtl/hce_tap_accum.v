// ============================================================================
// hce_tap_accum.v  Delay accumulator and lane delays of one tap
// ============================================================================

module hce_tap_accum #(
    parameter OUTPUTS = 1
) (
    clk,
    rst_n,
    pend_valid,
    pend_load_delay,
    pend_load_rate,
    pend_load_offset,
    pend_delay,
    pend_rate,
    pend_offsets,
    commit,
    commit_lane,
    n_s5,
    mu_s5,
    first_s5,
    sel_s5,
    lead_s5,
    clamp_s5
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DW = HCE_DELAY_WIDTH;
  localparam STEP_WIDTH = HCE_RATE_WIDTH + HCE_LANE_BITS;
  localparam SW = HCE_RATE_WIDTH + 4;
  localparam FRAC_DROP = HCE_DELAY_FRAC - HCE_MU_WIDTH;
  localparam POS_WIDTH = DW - FRAC_DROP;
  localparam OW = OUTPUTS * HCE_OFFSET_WIDTH;
  localparam [DW-1:0] DELAY_MAX = {DW{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire pend_valid;
  input wire pend_load_delay;
  input wire pend_load_rate;
  input wire pend_load_offset;
  input wire [DW-1:0] pend_delay;
  input wire [HCE_RATE_WIDTH-1:0] pend_rate;
  input wire [2*HCE_OFFSET_WIDTH-1:0] pend_offsets;
  input wire commit;
  input wire [HCE_LANE_BITS-1:0] commit_lane;
  output reg [OUTPUTS*HCE_LANES*HCE_INT_WIDTH-1:0] n_s5;
  output reg [OUTPUTS*HCE_LANES*HCE_MU_WIDTH-1:0] mu_s5;
  output reg [HCE_LANE_BITS-1:0] first_s5;
  output reg [HCE_LANES-1:0] sel_s5;
  output wire [HCE_LANES-1:0] lead_s5;
  output reg clamp_s5;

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
  // Tap state
  // ==========================================================================
  reg  [            DW-1:0] delay_q;
  reg  [HCE_RATE_WIDTH-1:0] rate_q;
  reg  [    STEP_WIDTH-1:0] rate3_q;
  reg  [            SW-1:0] rate5_q;
  reg  [            SW-1:0] rate6_q;
  reg  [            SW-1:0] rate7_q;
  reg  [            SW-1:0] rate9_q;
  reg  [            SW-1:0] rate10_q;
  reg  [            SW-1:0] rate11_q;
  reg  [            OW-1:0] offset_q;
  reg                       lanes_valid_q;

  wire [    STEP_WIDTH-1:0] rate_x1 = times1(rate_q);
  wire [    STEP_WIDTH-1:0] rate_x4 = times4(rate_q);
  wire [            SW-1:0] rate_x8 = times8(rate_q);

  // ==========================================================================
  // Pending record, captured while it is valid
  // ==========================================================================
  // The record is stable for eight clocks before the commit pulse, and the
  // rate only changes at commits, so the stages below settle in time.
  reg  [HCE_RATE_WIDTH-1:0] next_rate_q;
  reg                       load_delay_q;
  reg  [            DW-1:0] load_value_q;
  reg                       load_offset_q;
  reg  [            OW-1:0] offset_load_q;

  wire [            OW-1:0] offset_load;

  // Array offsets, taken as 8.0 above 8.0
  genvar o;
  generate
    if (OUTPUTS == 2) begin : g_offset_load
      for (o = 0; o < 2; o = o + 1) begin : g_output
        wire [HCE_OFFSET_WIDTH-1:0] value = pend_offsets[o*HCE_OFFSET_WIDTH+:HCE_OFFSET_WIDTH];
        assign offset_load[o*HCE_OFFSET_WIDTH+:HCE_OFFSET_WIDTH] =
            (value > HCE_OFFSET_MAX) ? HCE_OFFSET_MAX : value;
      end
    end else begin : g_offset_none
      wire unused_offsets = &{1'b0, pend_offsets};
      assign offset_load = {HCE_OFFSET_WIDTH{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (pend_valid) begin
      next_rate_q   <= pend_load_rate ? pend_rate : rate_q;
      load_delay_q  <= pend_load_delay;
      load_value_q  <= pend_delay;
      load_offset_q <= pend_load_offset & (OUTPUTS == 2);
      offset_load_q <= offset_load;
    end
  end

  wire [STEP_WIDTH-1:0] next_x1 = times1(next_rate_q);
  wire [STEP_WIDTH-1:0] next_x2 = times2(next_rate_q);
  wire [STEP_WIDTH-1:0] next_x4 = times4(next_rate_q);
  wire [        SW-1:0] next_x8 = times8(next_rate_q);

  // ==========================================================================
  // Steps over a commit clock
  // ==========================================================================
  // The loop and the lane sums advance from A(c - 1), so a commit at lane j
  // adds V(j) = (4 + j) R + (4 - j) R' and the clock after it P(j) = j R +
  // (8 - j) R'. Lane k of a commit clock adds 4 R + j R + (k - j) R', and
  // lane k of the clock after it Z(j, k) = j R + (4 - j + k) R'. Every step
  // sum takes two clocks, the low half and its carry first, and none is more
  // than two sums deep. The operands hold still while the record is pending.
  localparam SUMS = 34;

  wire [SUMS*SW-1:0] sum_a;
  wire [SUMS*SW-1:0] sum_b;
  wire [SUMS*SW-1:0] sum_q;

  wire [SW-1:0] next_rate3_q;
  wire [SW-1:0] next_rate5_q;
  wire [SW-1:0] next_rate6_q;
  wire [SW-1:0] next_rate7_q;
  wire [SW-1:0] next_rate9_q;
  wire [SW-1:0] next_rate10_q;
  wire [SW-1:0] next_rate11_q;
  wire [SW-1:0] step_1_1_q;
  wire [SW-1:0] step_1_3_q;
  wire [SW-1:0] step_3_1_q;
  wire [4*SW-1:0] commit_steps;
  wire [4*SW-1:0] after_steps;
  wire [HCE_LANES*4*SW-1:0] after_lane_steps;
  wire [6*SW-1:0] new_lane_steps;

  wire [SW-1:0] rate_wide1 = widen(rate_x1);
  wire [SW-1:0] rate_wide3 = widen(rate3_q);
  wire [SW-1:0] rate_wide4 = widen(rate_x4);
  wire [SW-1:0] next_wide1 = widen(next_x1);
  wire [SW-1:0] next_wide2 = widen(next_x2);
  wire [SW-1:0] next_wide4 = widen(next_x4);

  // 7 R' is 8 R' + 1 - (R' + 1), the low bit of 8 R' being free
  assign sum_a = {
    rate7_q,
    rate7_q,
    rate7_q,
    rate6_q,
    rate6_q,
    rate6_q,
    rate5_q,
    rate5_q,
    rate5_q,
    rate_wide4,
    rate_wide4,
    rate_wide4,
    rate6_q,
    rate5_q,
    rate5_q,
    rate_wide4,
    rate_wide4,
    rate_wide4,
    next_x8,
    next_x8,
    next_x8,
    step_3_1_q,
    step_1_1_q,
    rate7_q,
    rate6_q,
    rate5_q,
    rate_wide4,
    rate_wide3,
    rate_wide1,
    rate_wide1,
    next_x8 | {{(SW - 1) {1'b0}}, 1'b1},
    next_wide4,
    next_wide4,
    next_wide1
  };

  assign sum_b = {
    next_wide4,
    next_rate3_q,
    next_wide2,
    next_rate5_q,
    next_wide4,
    next_rate3_q,
    next_rate6_q,
    next_rate5_q,
    next_wide4,
    next_rate7_q,
    next_rate6_q,
    next_rate5_q,
    next_wide1,
    next_wide2,
    next_wide1,
    next_rate3_q,
    next_wide2,
    next_wide1,
    next_rate3_q,
    next_wide2,
    next_wide1,
    next_wide4,
    next_rate6_q,
    next_wide1,
    next_wide2,
    next_rate3_q,
    next_wide4,
    next_wide1,
    next_rate3_q,
    next_wide1,
    ~next_wide1,
    next_wide2,
    next_wide1,
    next_wide2
  };

  hce_tap_split_add #(
      .WIDTH(SW),
      .COUNT(SUMS)
  ) u_sums (
      .clk      (clk),
      .add_a    (sum_a),
      .add_b    (sum_b),
      .add_sum_q(sum_q)
  );

  assign next_rate3_q = sum_q[0*SW+:SW];
  assign next_rate5_q = sum_q[1*SW+:SW];
  assign next_rate6_q = sum_q[2*SW+:SW];
  assign next_rate7_q = sum_q[3*SW+:SW];
  assign step_1_1_q = sum_q[4*SW+:SW];
  assign step_1_3_q = sum_q[5*SW+:SW];
  assign step_3_1_q = sum_q[6*SW+:SW];
  assign next_rate9_q = sum_q[13*SW+:SW];
  assign next_rate10_q = sum_q[14*SW+:SW];
  assign next_rate11_q = sum_q[15*SW+:SW];

  wire [SW-1:0] step_2_6 = {step_1_3_q[SW-2:0], 1'b0};
  wire unused_step_top = step_1_3_q[SW-1];

  // V(0) to V(3), then P(0) to P(3)
  assign commit_steps = {sum_q[10*SW+:SW], sum_q[9*SW+:SW], sum_q[8*SW+:SW], sum_q[7*SW+:SW]};
  assign after_steps = {sum_q[12*SW+:SW], step_2_6, sum_q[11*SW+:SW], next_x8};

  // W(j, k) = 4 R + Z(j, k) for k = 0 to 3, each for j = 0 to 3
  assign after_lane_steps = {
    sum_q[33*SW+:SW],
    sum_q[30*SW+:SW],
    sum_q[27*SW+:SW],
    sum_q[24*SW+:SW],
    sum_q[32*SW+:SW],
    sum_q[29*SW+:SW],
    sum_q[26*SW+:SW],
    sum_q[23*SW+:SW],
    sum_q[31*SW+:SW],
    sum_q[28*SW+:SW],
    sum_q[25*SW+:SW],
    sum_q[22*SW+:SW],
    commit_steps
  };

  // 4 R + j R + (k - j) R' for the pairs (0, 1) (0, 2) (0, 3) (1, 2) (1, 3)
  // (2, 3)
  assign new_lane_steps = {
    sum_q[21*SW+:SW],
    sum_q[20*SW+:SW],
    sum_q[19*SW+:SW],
    sum_q[18*SW+:SW],
    sum_q[17*SW+:SW],
    sum_q[16*SW+:SW]
  };

  // ==========================================================================
  // Values that do not depend on the accumulator
  // ==========================================================================
  // A load restarts from the loaded delay D, and a base A + j * R that clamps
  // restarts from the bound it hit. Only a positive rate reaches the top and
  // only a negative one the bottom. Both are summed as D + d * R' for d = 1
  // to 8 over three clocks, the low and middle parts of the step first, and
  // saturated in the third.
  localparam ALT_COUNT = 2 * HCE_LANES + 1;
  localparam SPLIT = SW / 2;
  localparam MID = SW - SPLIT;
  localparam HW = DW - SW;

  wire [DW-1:0] restart_base = rate_q[HCE_RATE_WIDTH-1] ? {DW{1'b0}} : DELAY_MAX;
  wire [(ALT_COUNT-1)*SW-1:0] alt_steps = {
    next_x8,
    next_rate7_q,
    next_rate6_q,
    next_rate5_q,
    widen(next_x4),
    next_rate3_q,
    widen(next_x2),
    widen(next_x1)
  };

  reg [ALT_COUNT*DW-1:0] load_sum_q;
  reg [ALT_COUNT-1:0] load_out_q;
  reg [ALT_COUNT*DW-1:0] restart_sum_q;
  reg [ALT_COUNT-1:0] restart_out_q;

  // alt_q[d] is the value at d samples after the commit sample, alt_out_q[d]
  // its clamp flag for a lane, and loop_out_q[d] the flag for the loop,
  // where a restart always counts as a clamp.
  reg [ALT_COUNT*DW-1:0] alt_q;
  reg [ALT_COUNT-1:0] alt_out_q;
  reg [ALT_COUNT-1:0] loop_out_q;

  always @(posedge clk) begin
    load_sum_q[0+:DW]    <= load_value_q;
    load_out_q[0]        <= 1'b0;
    restart_sum_q[0+:DW] <= restart_base;
    restart_out_q[0]     <= 1'b0;
  end

  // High part of each base, with its carried values, shared by every d
  reg [2*HW-1:0] alt_high_q;
  reg [2*HW-1:0] alt_high_inc_q;
  reg [2*HW-1:0] alt_high_dec_q;
  reg [1:0] alt_high_ones_q;
  reg [1:0] alt_high_zero_q;

  genvar d;
  genvar w;
  generate
    for (w = 0; w < 2; w = w + 1) begin : g_alt_high
      wire [HW-1:0] high = (w == 1) ? restart_base[DW-1:SW] : load_value_q[DW-1:SW];

      always @(posedge clk) begin
        alt_high_q[w*HW+:HW]     <= high;
        alt_high_inc_q[w*HW+:HW] <= high + 1'b1;
        alt_high_dec_q[w*HW+:HW] <= high - 1'b1;
        alt_high_ones_q[w]       <= &high;
        alt_high_zero_q[w]       <= ~(|high);
      end
    end

    for (d = 1; d < ALT_COUNT; d = d + 1) begin : g_alt_sum
      wire [SW-1:0] step = alt_steps[(d-1)*SW+:SW];
      wire negative = step[SW-1];

      // w = 0 sums from the loaded delay, w = 1 from the restart bound
      for (w = 0; w < 2; w = w + 1) begin : g_base
        wire [DW-1:0] base = (w == 1) ? restart_base : load_value_q;
        wire unused_base_high = &{1'b0, base[DW-1:SW]};
        reg [SPLIT:0] low_q;
        reg [SPLIT-1:0] low_s2_q;
        reg [MID:0] mid_q;

        always @(posedge clk) begin
          low_q <= {1'b0, base[SPLIT-1:0]} + {1'b0, step[SPLIT-1:0]};
          low_s2_q <= low_q[SPLIT-1:0];
          mid_q <= {1'b0, base[SW-1:SPLIT]} + {1'b0, step[SW-1:SPLIT]}
              + {{MID{1'b0}}, low_q[SPLIT]};
        end

        wire up = mid_q[MID] & ~negative;
        wire down = ~mid_q[MID] & negative;
        wire over = up & alt_high_ones_q[w];
        wire under = down & alt_high_zero_q[w];
        wire [HW-1:0] high_sum = up ? alt_high_inc_q[w*HW+:HW] :
            (down ? alt_high_dec_q[w*HW+:HW] : alt_high_q[w*HW+:HW]);
        wire [DW-1:0] sum = over ? DELAY_MAX :
            (under ? {DW{1'b0}} : {high_sum, mid_q[MID-1:0], low_s2_q});

        if (w == 1) begin : g_restart
          always @(posedge clk) begin
            restart_sum_q[d*DW+:DW] <= sum;
            restart_out_q[d]        <= over | under;
          end
        end else begin : g_load
          always @(posedge clk) begin
            load_sum_q[d*DW+:DW] <= sum;
            load_out_q[d]        <= over | under;
          end
        end
      end
    end

    for (d = 0; d < ALT_COUNT; d = d + 1) begin : g_alt
      always @(posedge clk) begin
        alt_q[d*DW+:DW] <= load_delay_q ? load_sum_q[d*DW+:DW] : restart_sum_q[d*DW+:DW];
        alt_out_q[d]    <= load_delay_q ? load_out_q[d] : restart_out_q[d];
        loop_out_q[d]   <= ~load_delay_q | load_out_q[d];
      end
    end
  endgenerate

  // A lane is at most three samples past the commit, the loop at least one
  // and the clock after the commit at least five
  wire unused_alt_flags = &{
    1'b0, loop_out_q[0], loop_out_q[ALT_COUNT-1:HCE_LANES+1]
  };

  // ==========================================================================
  // Two-clock sums of the accumulator
  // ==========================================================================
  // A(c + 1) is summed from A(c - 1). Clock c - 1 adds the low part and the
  // middle part for both carries out of it, and clock c picks the middle by
  // the carry and steps or clamps the upper part. Between commits this is
  // A(c - 1) + 8 R, which clamps exactly where two steps of 4 R do, because
  // both steps move the same way. The same sums from A(c - 2) predict
  // whether A(c) + j * R clamps. Commits are at least 16 clocks apart, so
  // the rate cannot change between the two clocks of a sum.
  localparam LOOP_SUMS = 3 * HCE_LANES;
  localparam PAIR_COUNT = 10;
  localparam FAR_COUNT = LOOP_SUMS + PAIR_COUNT;
  localparam LOW = 24;
  localparam STEP_HIGH = SW - LOW;
  localparam UPPER_LSB = LOW + STEP_HIGH;
  localparam UPPER = DW - UPPER_LSB;

  // Lane sum pairs (j, k) in the order (0, 0) (0, 1) (0, 2) (0, 3) (1, 1)
  // (1, 2) (1, 3) (2, 2) (2, 3) (3, 3). The pairs (k, k) are also the old
  // lanes.
  function integer pair_index;
    input integer first;
    input integer column;
    begin
      pair_index = first * HCE_LANES - (first * (first - 1)) / 2 + column - first;
    end
  endfunction

  // The old lanes add (4 + k) R
  genvar j;
  wire [HCE_LANES*SW-1:0] old_steps = {rate7_q, rate6_q, rate5_q, rate_wide4};

  wire [PAIR_COUNT*SW-1:0] pair_steps = {
    old_steps[3*SW+:SW],
    new_lane_steps[5*SW+:SW],
    old_steps[2*SW+:SW],
    new_lane_steps[4*SW+:SW],
    new_lane_steps[3*SW+:SW],
    old_steps[1*SW+:SW],
    new_lane_steps[2*SW+:SW],
    new_lane_steps[1*SW+:SW],
    new_lane_steps[0*SW+:SW],
    old_steps[0*SW+:SW]
  };

  // Run, V(0) to V(3), P(0) to P(3), 9 R, 10 R and 11 R, then the pairs
  wire [FAR_COUNT*SW-1:0] far_steps = {
    pair_steps, rate11_q, rate10_q, rate9_q, after_steps, commit_steps, rate_x8
  };
  wire [FAR_COUNT*DW-1:0] far_sum;
  wire [FAR_COUNT-1:0] far_out;

  // Shared middle and upper parts of A(c - 1), the upper stepped by one either way
  reg [STEP_HIGH-1:0] far_middle_q;
  reg [UPPER-1:0] far_upper_q;
  reg [UPPER-1:0] far_upper_inc_q;
  reg [UPPER-1:0] far_upper_dec_q;
  reg far_upper_ones_q;
  reg far_upper_zero_q;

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

  // The middle part and the step or clamp of the upper part are decided for
  // both low carries in the first clock, so that the second clock has no
  // adder on the loop and only selects by the registered carry.
  genvar s;
  generate
    for (s = 0; s < FAR_COUNT; s = s + 1) begin : g_far
      wire [SW-1:0] step = far_steps[s*SW+:SW];
      wire negative = step[SW-1];
      wire [STEP_HIGH:0] middle0 = {1'b0, delay_middle} + {1'b0, step[SW-1:LOW]};
      wire [STEP_HIGH:0] middle1 = {1'b0, delay_middle} + {1'b0, step[SW-1:LOW]} + 1'b1;
      wire [1:0] up = {middle1[STEP_HIGH], middle0[STEP_HIGH]} & {2{~negative}};
      wire [1:0] down = ~{middle1[STEP_HIGH], middle0[STEP_HIGH]} & {2{negative}};

      reg [LOW:0] low_q;
      reg [STEP_HIGH-1:0] middle0_q;
      reg [STEP_HIGH-1:0] middle1_q;
      reg [1:0] up_q;
      reg [1:0] down_q;
      reg [1:0] over_q;
      reg [1:0] under_q;

      // Reset, so that the first sums after reset hold the accumulator at zero
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          low_q     <= {(LOW + 1) {1'b0}};
          middle0_q <= {STEP_HIGH{1'b0}};
          middle1_q <= {STEP_HIGH{1'b0}};
          up_q      <= 2'b00;
          down_q    <= 2'b00;
          over_q    <= 2'b00;
          under_q   <= 2'b00;
        end else begin
          low_q     <= {1'b0, delay_q[LOW-1:0]} + {1'b0, step[LOW-1:0]};
          middle0_q <= middle0[STEP_HIGH-1:0];
          middle1_q <= middle1[STEP_HIGH-1:0];
          up_q      <= up;
          down_q    <= down;
          over_q    <= up & {2{upper_ones}};
          under_q   <= down & {2{upper_zero}};
        end
      end

      // Second clock
      wire carry = low_q[LOW];
      wire [STEP_HIGH-1:0] middle_sum = carry ? middle1_q : middle0_q;
      wire up_sum = carry ? up_q[1] : up_q[0];
      wire down_sum = carry ? down_q[1] : down_q[0];
      wire over = carry ? over_q[1] : over_q[0];
      wire under = carry ? under_q[1] : under_q[0];
      wire [UPPER-1:0] upper_sum = up_sum ? far_upper_inc_q :
          (down_sum ? far_upper_dec_q : far_upper_q);

      assign far_sum[s*DW+:DW] = over ? DELAY_MAX :
          (under ? {DW{1'b0}} : {upper_sum, middle_sum, low_q[LOW-1:0]});
      assign far_out[s] = over | under;
    end
  endgenerate

  wire [DW-1:0] run_sum = far_sum[0+:DW];
  wire run_out = far_out[0];

  // Only the clamp flags of the predictions are used
  wire unused_lead_sums = &{1'b0, far_sum[LOOP_SUMS*DW-1:(LOOP_SUMS-3)*DW]};

  // ==========================================================================
  // Accumulator loop
  // ==========================================================================
  // The commit lane and the commit pulse only select among finished sums,
  // because they arrive late through a wide fan-out. The clock after a
  // commit takes P(j) or the precomputed value for 8 - j, chosen at the
  // commit. A commit at lane 0 also restarts when A(m) itself was clamped,
  // because V(0) assumes that A(m) = A(m - 1) + 4 R.
  reg [HCE_LANES-1:0] lead_out_q;
  reg after_q;
  reg after_alt_q;
  reg [HCE_LANES-1:0] after_hot_q;
  reg [DW-1:0] after_value_q;
  reg after_value_out_q;

  wire [HCE_LANES-1:0] use_alt = {lead_out_q[HCE_LANES-1:1], 1'b0} | {HCE_LANES{load_delay_q}};
  wire [HCE_LANES-1:0] loop_alt = use_alt | {{(HCE_LANES - 1) {1'b0}}, lead_out_q[0]};
  wire [HCE_LANE_BITS-1:0] remain_lanes = -commit_lane;
  wire [HCE_LANE_BITS:0] remain = (commit_lane == 2'd0) ? HCE_LANES : {1'b0, remain_lanes};
  wire [HCE_LANES*DW-1:0] after_values = alt_q[(HCE_LANES+1)*DW+:HCE_LANES*DW];
  wire [HCE_LANES-1:0] after_outs = alt_out_q[HCE_LANES+1+:HCE_LANES];
  wire [HCE_LANE_BITS-1:0] after_index = ~commit_lane;

  // One-hot selects, so that a single and-or level follows the sums
  wire [HCE_LANES-1:0] lane_hot = {{(HCE_LANES - 1) {1'b0}}, 1'b1} << commit_lane;
  wire sel_run = ~commit & ~after_q;
  wire sel_alt = commit & loop_alt[commit_lane];
  wire [HCE_LANES-1:0] sel_commit = {HCE_LANES{commit}} & lane_hot & ~loop_alt;
  wire sel_after_alt = after_q & after_alt_q;
  wire [HCE_LANES-1:0] sel_after = {HCE_LANES{after_q & ~after_alt_q}} & after_hot_q;
  wire [DW-1:0] alt_loop = alt_q[remain*DW+:DW];

  // A restart at lane 0 has no clamped base sum
  wire alt_loop_out = lane_hot[0] ? alt_out_q[HCE_LANES] : loop_out_q[{1'b0, remain}];

  reg [DW-1:0] delay_next;
  reg clamp_next;
  integer lane_index;

  always @* begin
    delay_next = ({DW{sel_run}} & run_sum) | ({DW{sel_alt}} & alt_loop)
        | ({DW{sel_after_alt}} & after_value_q);
    clamp_next = (sel_run & run_out) | (sel_alt & alt_loop_out)
        | (sel_after_alt & after_value_out_q);
    for (lane_index = 0; lane_index < HCE_LANES; lane_index = lane_index + 1) begin
      delay_next = delay_next
          | ({DW{sel_commit[lane_index]}} & far_sum[(1+lane_index)*DW+:DW])
          | ({DW{sel_after[lane_index]}} & far_sum[(1+HCE_LANES+lane_index)*DW+:DW]);
      clamp_next = clamp_next | (sel_commit[lane_index] & far_out[1+lane_index])
          | (sel_after[lane_index] & far_out[1+HCE_LANES+lane_index]);
    end
  end

  // The value for 8 - j, taken at the commit
  always @(posedge clk) begin
    after_value_q     <= after_values[after_index*DW+:DW];
    after_value_out_q <= after_outs[after_index];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q       <= {DW{1'b0}};
      rate_q        <= {HCE_RATE_WIDTH{1'b0}};
      rate3_q       <= {STEP_WIDTH{1'b0}};
      rate5_q       <= {SW{1'b0}};
      rate6_q       <= {SW{1'b0}};
      rate7_q       <= {SW{1'b0}};
      rate9_q       <= {SW{1'b0}};
      rate10_q      <= {SW{1'b0}};
      rate11_q      <= {SW{1'b0}};
      offset_q      <= {OW{1'b0}};
      lead_out_q    <= {HCE_LANES{1'b0}};
      after_q       <= 1'b0;
      after_alt_q   <= 1'b0;
      after_hot_q   <= {HCE_LANES{1'b0}};
      lanes_valid_q <= 1'b0;
    end else begin
      delay_q       <= delay_next;
      lead_out_q    <= {far_out[LOOP_SUMS-1:LOOP_SUMS-3], run_out};
      after_q       <= commit;
      after_alt_q   <= loop_alt[commit_lane];
      after_hot_q   <= lane_hot;
      lanes_valid_q <= 1'b1;
      if (commit) begin
        rate_q   <= next_rate_q;
        rate3_q  <= next_rate3_q[STEP_WIDTH-1:0];
        rate5_q  <= next_rate5_q;
        rate6_q  <= next_rate6_q;
        rate7_q  <= next_rate7_q;
        rate9_q  <= next_rate9_q;
        rate10_q <= next_rate10_q;
        rate11_q <= next_rate11_q;
      end
      if (commit & load_offset_q) begin
        offset_q <= offset_load_q;
      end
    end
  end

  // ==========================================================================
  // Lane sums, registered at E(m + 3)
  // ==========================================================================
  // Every lane delay that a commit can give is summed from A(m - 1) here,
  // and the next clock only selects. The lane k under commit lane j is
  // A + k * R for k < j, A + j * R + (k - j) * R' from j onwards, and
  // alt_q[k - j] after a load or a restart. Where A(m) was clamped, a lane
  // k >= 1 clamps as well, and the sums from A(m - 1) give the bound. In the
  // clock after a commit that restarted, the old lanes take
  // alt_q[4 - j + k], chosen at the commit.
  reg [HCE_LANES*POS_WIDTH-1:0] after_lane_q;
  reg [HCE_LANES-1:0] after_lane_out_q;

  generate
    for (j = 0; j < HCE_LANES; j = j + 1) begin : g_after_lane
      localparam [HCE_LANE_BITS:0] LANE = j;
      wire [HCE_LANE_BITS:0] distance = LANE + HCE_LANES - {1'b0, commit_lane};
      wire [DW-1:0] value = alt_q[distance*DW+:DW];
      wire unused_value = &{1'b0, value[FRAC_DROP-1:0]};

      always @(posedge clk) begin
        after_lane_q[j*POS_WIDTH+:POS_WIDTH] <= value[DW-1:FRAC_DROP];
        after_lane_out_q[j]                  <= alt_out_q[{1'b0, distance}];
      end
    end
  endgenerate

  // The old lanes of the clock after a commit are A(m - 2) + W(j, k), over
  // three clocks: all sixteen low carries, then all sixteen middle parts for
  // both carries with the choice by the commit lane, then the choice by the
  // carry. Only bits from FRAC_DROP up are kept, and FRAC_DROP equals LOW, so
  // the low part leaves nothing but its carry.
  reg [UPPER-1:0] after_upper_q;
  reg [UPPER-1:0] after_upper_inc_q;
  reg [UPPER-1:0] after_upper_dec_q;
  wire [HCE_LANES*POS_WIDTH-1:0] after_sum;
  wire [HCE_LANES-1:0] after_sum_out;

  always @(posedge clk) begin
    after_upper_q     <= far_upper_q;
    after_upper_inc_q <= far_upper_inc_q;
    after_upper_dec_q <= far_upper_dec_q;
  end

  genvar k;
  generate
    for (k = 0; k < HCE_LANES; k = k + 1) begin : g_after_sum
      wire [HCE_LANES*SW-1:0] steps = after_lane_steps[k*HCE_LANES*SW+:HCE_LANES*SW];
      wire [HCE_LANES-1:0] carries;
      wire [HCE_LANES*STEP_HIGH-1:0] middles0;
      wire [HCE_LANES*STEP_HIGH-1:0] middles1;
      wire [HCE_LANES*2-1:0] ups;
      wire [HCE_LANES*2-1:0] downs;

      // far_middle_q holds the middle part of A(m - 2) in the clock after the
      // low carries
      for (j = 0; j < HCE_LANES; j = j + 1) begin : g_first
        wire [SW-1:0] step = steps[j*SW+:SW];
        wire [LOW:0] low = {1'b0, delay_q[LOW-1:0]} + {1'b0, step[LOW-1:0]};
        wire negative = step[SW-1];
        wire [STEP_HIGH:0] middle0 = {1'b0, far_middle_q} + {1'b0, step[SW-1:LOW]};
        wire [STEP_HIGH:0] middle1 = {1'b0, far_middle_q} + {1'b0, step[SW-1:LOW]} + 1'b1;
        reg low_carry_q;

        always @(posedge clk) begin
          low_carry_q <= low[LOW];
        end

        assign carries[j] = low_carry_q;
        assign middles0[j*STEP_HIGH+:STEP_HIGH] = middle0[STEP_HIGH-1:0];
        assign middles1[j*STEP_HIGH+:STEP_HIGH] = middle1[STEP_HIGH-1:0];
        assign ups[j*2+:2] = {middle1[STEP_HIGH], middle0[STEP_HIGH]} & {2{~negative}};
        assign downs[j*2+:2] = ~{middle1[STEP_HIGH], middle0[STEP_HIGH]} & {2{negative}};
      end

      wire [1:0] up = ups[commit_lane*2+:2];
      wire [1:0] down = downs[commit_lane*2+:2];

      reg carry_q;
      reg [STEP_HIGH-1:0] middle0_q;
      reg [STEP_HIGH-1:0] middle1_q;
      reg [1:0] up_q;
      reg [1:0] down_q;
      reg [1:0] over_q;
      reg [1:0] under_q;

      always @(posedge clk) begin
        carry_q   <= carries[commit_lane];
        middle0_q <= middles0[commit_lane*STEP_HIGH+:STEP_HIGH];
        middle1_q <= middles1[commit_lane*STEP_HIGH+:STEP_HIGH];
        up_q      <= up;
        down_q    <= down;
        over_q    <= up & {2{far_upper_ones_q}};
        under_q   <= down & {2{far_upper_zero_q}};
      end

      wire [STEP_HIGH-1:0] middle_sum = carry_q ? middle1_q : middle0_q;
      wire up_sum = carry_q ? up_q[1] : up_q[0];
      wire down_sum = carry_q ? down_q[1] : down_q[0];
      wire over = carry_q ? over_q[1] : over_q[0];
      wire under = carry_q ? under_q[1] : under_q[0];
      wire [UPPER-1:0] upper_sum = up_sum ? after_upper_inc_q :
          (down_sum ? after_upper_dec_q : after_upper_q);

      assign after_sum[k*POS_WIDTH+:POS_WIDTH] = over ? {POS_WIDTH{1'b1}} :
          (under ? {POS_WIDTH{1'b0}} : {upper_sum, middle_sum});
      assign after_sum_out[k] = over | under;
    end
  endgenerate

  reg [PAIR_COUNT*POS_WIDTH-1:0] pair_s3;
  reg [PAIR_COUNT-1:0] pair_out_s3;

  genvar pair;
  generate
    for (pair = 0; pair < PAIR_COUNT; pair = pair + 1) begin : g_pair
      wire [DW-1:0] sum = far_sum[(LOOP_SUMS+pair)*DW+:DW];
      wire unused_fraction = &{1'b0, sum[FRAC_DROP-1:0]};
      reg [POS_WIDTH-1:0] value;
      reg value_out;
      integer old_lane;

      // Old lanes after a commit. Lane 0 of an old set never clamps, though
      // its sum from A(m - 1) does where A(m) was clamped.
      always @* begin
        value     = sum[DW-1:FRAC_DROP];
        value_out = (pair != 0) & far_out[LOOP_SUMS+pair];
        for (old_lane = 0; old_lane < HCE_LANES; old_lane = old_lane + 1) begin
          if (pair == pair_index(old_lane, old_lane) && after_q) begin
            value     = after_alt_q ? after_lane_q[old_lane*POS_WIDTH+:POS_WIDTH] :
                after_sum[old_lane*POS_WIDTH+:POS_WIDTH];
            value_out = (pair != 0) & (after_alt_q ? after_lane_out_q[old_lane] : after_sum_out[old_lane]);
          end
        end
      end

      always @(posedge clk) begin
        pair_s3[pair*POS_WIDTH+:POS_WIDTH] <= value;
        pair_out_s3[pair]                  <= value_out;
      end
    end
  endgenerate

  // Lanes before the commit lane keep the old set
  reg [HCE_LANES-1:0] sel_next;
  always @* begin
    case (commit_lane)
      2'd0:    sel_next = 4'b0000;
      2'd1:    sel_next = 4'b0001;
      2'd2:    sel_next = 4'b0011;
      default: sel_next = 4'b0111;
    endcase
  end

  reg [HCE_LANE_BITS-1:0] first_s3;
  reg [HCE_LANES-1:0] sel_s3;
  reg [HCE_LANES-1:0] new_s3;
  reg [HCE_LANES-1:0] alt_sel_s3;
  reg [HCE_LANES*POS_WIDTH-1:0] alt_s3;
  reg [HCE_LANES-1:0] alt_out_s3;
  reg [HCE_LANES*OW-1:0] offset_s3;
  reg clamp_s3;

  genvar lane;
  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane_alt
      localparam [HCE_LANE_BITS-1:0] LANE = lane;
      wire [HCE_LANE_BITS-1:0] distance = LANE - commit_lane;
      wire is_new = commit & ~sel_next[lane];
      wire [DW-1:0] alt = alt_q[distance*DW+:DW];
      wire unused_alt_fraction = &{1'b0, alt[FRAC_DROP-1:0]};

      always @(posedge clk) begin
        new_s3[lane]                      <= is_new;
        alt_sel_s3[lane]                  <= is_new & loop_alt[commit_lane];
        alt_s3[lane*POS_WIDTH+:POS_WIDTH] <= alt[DW-1:FRAC_DROP];
        alt_out_s3[lane]                  <= alt_out_q[{2'b00, distance}];
        offset_s3[lane*OW+:OW]            <= (is_new & load_offset_q) ? offset_load_q : offset_q;
      end
    end
  endgenerate

  always @(posedge clk) begin
    first_s3 <= commit ? commit_lane : {HCE_LANE_BITS{1'b0}};
    sel_s3   <= commit ? sel_next : {HCE_LANES{1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamp_s3 <= 1'b0;
    end else begin
      clamp_s3 <= clamp_next;
    end
  end

  // ==========================================================================
  // Lane delays, registered at E(m + 4)
  // ==========================================================================
  reg [               HCE_LANES*POS_WIDTH-1:0] position_s4;
  reg [OUTPUTS*HCE_LANES*HCE_OFFSET_WIDTH-1:0] offset_s4;
  reg [                         HCE_LANES-1:0] lane_clamp;
  reg [                         HCE_LANES-1:0] lane_clamp_s4;
  reg [                     HCE_LANE_BITS-1:0] first_s4;
  reg [                         HCE_LANES-1:0] sel_s4;
  reg                                          clamp_s4;

  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane
      wire [HCE_LANES*POS_WIDTH-1:0] fresh;
      wire [HCE_LANES-1:0] fresh_out;
      reg [POS_WIDTH-1:0] position;

      // Sums of this lane by commit lane, for the commit lanes up to it
      for (j = 0; j < HCE_LANES; j = j + 1) begin : g_first
        localparam PAIR = (j <= lane) ? pair_index(j, lane) : pair_index(lane, lane);
        assign fresh[j*POS_WIDTH+:POS_WIDTH] = pair_s3[PAIR*POS_WIDTH+:POS_WIDTH];
        assign fresh_out[j] = pair_out_s3[PAIR];
      end

      always @* begin
        if (alt_sel_s3[lane]) begin
          position         = alt_s3[lane*POS_WIDTH+:POS_WIDTH];
          lane_clamp[lane] = alt_out_s3[lane];
        end else if (new_s3[lane]) begin
          position         = fresh[first_s3*POS_WIDTH+:POS_WIDTH];
          lane_clamp[lane] = fresh_out[first_s3];
        end else begin
          position         = pair_s3[pair_index(lane, lane)*POS_WIDTH+:POS_WIDTH];
          lane_clamp[lane] = pair_out_s3[pair_index(lane, lane)];
        end
      end

      always @(posedge clk) begin
        position_s4[lane*POS_WIDTH+:POS_WIDTH] <= position;
      end

      for (o = 0; o < OUTPUTS; o = o + 1) begin : g_output
        always @(posedge clk) begin
          offset_s4[(o*HCE_LANES+lane)*HCE_OFFSET_WIDTH+:HCE_OFFSET_WIDTH] <=
              offset_s3[lane*OW+o*HCE_OFFSET_WIDTH+:HCE_OFFSET_WIDTH];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    first_s4 <= first_s3;
    sel_s4   <= sel_s3;
  end

  // Lane flags are held low until the lane sums come from reset state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_clamp_s4 <= {HCE_LANES{1'b0}};
      clamp_s4      <= 1'b0;
      clamp_s5      <= 1'b0;
    end else begin
      lane_clamp_s4 <= lanes_valid_q ? lane_clamp : {HCE_LANES{1'b0}};
      clamp_s4      <= clamp_s3;
      clamp_s5      <= clamp_s4 | (|lane_clamp_s4);
    end
  end

  // ==========================================================================
  // Integer delay and fraction per output, registered at E(m + 5)
  // ==========================================================================
  // The integer part is summed for both carries out of the fraction, so that
  // the Array offset adds no carry chain longer than the fraction.
  localparam POS_HIGH = POS_WIDTH - HCE_MU_WIDTH;
  localparam OFFSET_HIGH = HCE_OFFSET_WIDTH - HCE_MU_WIDTH;

  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_position
      for (o = 0; o < OUTPUTS; o = o + 1) begin : g_output
        localparam ELEMENT = o * HCE_LANES + lane;
        wire [POS_WIDTH-1:0] base = position_s4[lane*POS_WIDTH+:POS_WIDTH];
        wire [HCE_OFFSET_WIDTH-1:0] offset =
            offset_s4[ELEMENT*HCE_OFFSET_WIDTH+:HCE_OFFSET_WIDTH];
        wire [HCE_MU_WIDTH:0] fraction =
            {1'b0, base[HCE_MU_WIDTH-1:0]} + {1'b0, offset[HCE_MU_WIDTH-1:0]};
        wire [POS_HIGH:0] whole0 = {1'b0, base[POS_WIDTH-1:HCE_MU_WIDTH]}
            + {{(POS_HIGH + 1 - OFFSET_HIGH) {1'b0}}, offset[HCE_OFFSET_WIDTH-1:HCE_MU_WIDTH]};
        wire [POS_HIGH+1:0] whole1 = {1'b0, base[POS_WIDTH-1:HCE_MU_WIDTH], 1'b1}
            + {{(POS_HIGH + 1 - OFFSET_HIGH) {1'b0}}, offset[HCE_OFFSET_WIDTH-1:HCE_MU_WIDTH], 1'b1};
        wire unused_whole1 = whole1[0];

        always @(posedge clk) begin
          n_s5[ELEMENT*HCE_INT_WIDTH+:HCE_INT_WIDTH] <=
              fraction[HCE_MU_WIDTH] ? whole1[POS_HIGH+1:1] : whole0;
          mu_s5[ELEMENT*HCE_MU_WIDTH+:HCE_MU_WIDTH] <= fraction[HCE_MU_WIDTH-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    first_s5 <= first_s4;
    sel_s5   <= sel_s4;
  end

  // Lanes where output 1 has the larger offset
  generate
    if (OUTPUTS == 2) begin : g_lead
      reg [HCE_LANES-1:0] lead_q;

      for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lead_lane
        always @(posedge clk) begin
          lead_q[lane] <= offset_s4[(HCE_LANES+lane)*HCE_OFFSET_WIDTH+:HCE_OFFSET_WIDTH]
              > offset_s4[lane*HCE_OFFSET_WIDTH+:HCE_OFFSET_WIDTH];
        end
      end

      assign lead_s5 = lead_q;
    end else begin : g_lead_none
      assign lead_s5 = {HCE_LANES{1'b0}};
    end
  endgenerate

endmodule
