// ============================================================================
// hce_tap_gain.v  Gain ramp of one tap component
// ============================================================================

module hce_tap_gain (
    clk,
    rst_n,
    rec_load_gain,
    rec_target,
    rec_step,
    rec_ramp,
    commit,
    commit_lane,
    commit_early,
    commit_lane_early,
    gain_s25
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = HCE_GAIN_ACC_WIDTH;
  localparam GW = HCE_GAIN_WIDTH;
  localparam RW = HCE_RAMP_WIDTH;
  localparam FRAC_DROP = AW - GW;
  localparam LW = FRAC_DROP;
  localparam COUNT_WIDTH = HCE_LANE_BITS + 1;
  localparam [COUNT_WIDTH-1:0] ALL_LANES = HCE_LANES;
  localparam ALT_COUNT = HCE_LANES + 1;
  localparam PAIR_COUNT = 10;

  input wire clk;
  input wire rst_n;
  input wire rec_load_gain;
  input wire [GW-1:0] rec_target;
  input wire [AW-1:0] rec_step;
  input wire [RW-1:0] rec_ramp;
  input wire commit;
  input wire [HCE_LANE_BITS-1:0] commit_lane;
  input wire commit_early;
  input wire [HCE_LANE_BITS-1:0] commit_lane_early;
  output reg [HCE_LANES*GW-1:0] gain_s25;

  // Ramp lanes among the four of a clock
  function [COUNT_WIDTH-1:0] lane_count;
    input [RW-1:0] samples;
    begin
      lane_count = (|samples[RW-1:HCE_LANE_BITS]) ? ALL_LANES : {1'b0, samples[HCE_LANE_BITS-1:0]};
    end
  endfunction

  function [AW-1:0] times2;
    input [AW-1:0] value;
    begin
      times2 = value << 1;
    end
  endfunction

  function [AW-1:0] times4;
    input [AW-1:0] value;
    begin
      times4 = value << 2;
    end
  endfunction

  // Pairs (j, k) of commit lane and lane, as in hce_tap_accum
  function integer pair_index;
    input integer first;
    input integer column;
    begin
      pair_index = first * HCE_LANES - (first * (first - 1)) / 2 + column - first;
    end
  endfunction

  // ==========================================================================
  // Tap state
  // ==========================================================================
  // The level follows the ramp line at lane 0 of the clock and remain_q
  // counts the samples from there that are still on the ramp. Past the ramp
  // the gain is the target and the level is not used.
  reg [AW-1:0] step_q;
  reg [AW-1:0] step3_q;
  reg [GW-1:0] target_q;
  reg [RW-1:0] remain_q;

  // ==========================================================================
  // Precompute from the captured record
  // ==========================================================================
  // A commit that finds lane j on the old ramp starts the new ramp from
  // L + j * ST, so lane k from j onwards is L + j * ST + (k - j) * ST'. One
  // that finds the old ramp ended starts from the old target T, and lane k
  // is T + (k - j) * ST'.
  // Every step sum takes two clocks, the low half and its carry first, so
  // that no stage holds a whole carry chain. The operands hold still while
  // the record waits in the queue.
  localparam SUMS = 10;
  wire [AW-1:0] target_level = {target_q, {FRAC_DROP{1'b0}}};

  wire [SUMS*AW-1:0] sum_a;
  wire [SUMS*AW-1:0] sum_b;
  wire [SUMS*AW-1:0] sum_q;

  wire [AW-1:0] next_step3_q;
  wire [AW-1:0] step_1_1_q;
  wire [AW-1:0] step_1_2_q;
  wire [AW-1:0] step_2_1_q;
  wire [AW-1:0] ramped_step3_q;
  wire [AW-1:0] ramped_step1_q;

  assign sum_a = {{4{target_level}}, step_q, step3_q, times2(step_q), step_q, step_q, rec_step};

  assign sum_b = {
    times4(rec_step),
    next_step3_q,
    times2(rec_step),
    rec_step,
    next_step3_q,
    rec_step,
    rec_step,
    times2(rec_step),
    rec_step,
    times2(rec_step)
  };

  hce_tap_split_add #(
      .WIDTH(AW),
      .COUNT(SUMS)
  ) u_sums (
      .clk      (clk),
      .add_a    (sum_a),
      .add_b    (sum_b),
      .add_sum_q(sum_q)
  );

  // 3 ST' settles first and feeds ST + 3 ST'
  assign next_step3_q = sum_q[0*AW+:AW];
  assign step_1_1_q = sum_q[1*AW+:AW];
  assign step_1_2_q = sum_q[2*AW+:AW];
  assign step_2_1_q = sum_q[3*AW+:AW];
  assign ramped_step3_q = sum_q[4*AW+:AW];
  assign ramped_step1_q = sum_q[5*AW+:AW];

  wire [AW-1:0] ramped_step2 = times2(step_1_1_q);

  // target_sum_q[d] is T + d * ST'
  reg [AW-1:0] target_base_q;
  wire [ALT_COUNT*AW-1:0] target_sum_q = {sum_q[6*AW+:HCE_LANES*AW], target_base_q};

  always @(posedge clk) begin
    target_base_q <= target_level;
  end

  // ==========================================================================
  // Ramp loop
  // ==========================================================================
  wire load = commit & rec_load_gain;
  wire running = |remain_q[RW-1:HCE_LANE_BITS];
  wire ramped = running | (remain_q[HCE_LANE_BITS-1:0] > commit_lane);

  // Ramp samples left after this clock. The count after a load is formed a
  // clock ahead from the early commit lane.
  wire [RW:0] ramp_end = {1'b0, rec_ramp} + {{(RW + 1 - HCE_LANE_BITS) {1'b0}}, commit_lane_early};
  wire [RW-1:0] ramp_left = ramp_end[RW-1:0] - HCE_LANES;
  reg [RW-1:0] load_remain_q;

  always @(posedge clk) begin
    load_remain_q <= (|ramp_end[RW:HCE_LANE_BITS]) ? ramp_left : {RW{1'b0}};
  end

  wire [RW-1:0] remain_after_run = running ? remain_q - HCE_LANES : {RW{1'b0}};
  wire [RW-1:0] remain_next = load ? load_remain_q : remain_after_run;

  // The step or the target value of the next clock is chosen a clock ahead
  // from the early copy of the commit, so the loop holds one sum and one
  // choice. Commits are at least 16 clocks apart, so the clock before a load
  // never loads, and whether the old ramp still runs at the next commit lane
  // is read from remain_q without its decrement.
  wire [HCE_LANES*AW-1:0] ramped_steps = {
    ramped_step3_q, ramped_step2, ramped_step1_q, times4(rec_step)
  };
  wire load_early = commit_early & rec_load_gain;
  wire ramped_early = running & ((|remain_q[RW-1:HCE_LANE_BITS+1]) |
      (remain_q[HCE_LANE_BITS-1:0] > commit_lane_early));
  wire [AW-1:0] run_step = load ? rec_step : step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q   <= {AW{1'b0}};
      step3_q  <= {AW{1'b0}};
      target_q <= {GW{1'b0}};
      remain_q <= {RW{1'b0}};
    end else begin
      remain_q <= remain_next;
      if (load) begin
        step_q   <= rec_step;
        step3_q  <= next_step3_q;
        target_q <= rec_target;
      end
    end
  end

  // Lane steps (j, k) in pair order
  wire [PAIR_COUNT*AW-1:0] pair_steps = {
    step3_q,
    step_2_1_q,
    times2(step_q),
    step_1_2_q,
    step_1_1_q,
    step_q,
    next_step3_q,
    times2(rec_step),
    rec_step,
    {AW{1'b0}}
  };

  wire [PAIR_COUNT*GW-1:0] pair_s24;

  hce_tap_split_loop #(
      .WIDTH     (AW),
      .LOW       (LW),
      .PAIR_COUNT(PAIR_COUNT)
  ) u_loop (
      .clk              (clk),
      .rst_n            (rst_n),
      .commit_early     (load_early),
      .commit_lane_early(commit_lane_early),
      .load_early       (load_early & ~ramped_early),
      .run_step         (times4(run_step)),
      .commit_steps     (ramped_steps),
      .load_values      (target_sum_q[AW+:HCE_LANES*AW]),
      .pair_steps       (pair_steps),
      .pair_sums_q      (pair_s24)
  );

  // ==========================================================================
  // Lane selects and ramp flags, registered at E(m + 24)
  // ==========================================================================
  reg [HCE_LANES*GW-1:0] target_sum_s23;
  reg [HCE_LANES*GW-1:0] target_s23;
  reg [HCE_LANES-1:0] new_s23;
  reg [HCE_LANES-1:0] target_sel_s23;
  reg [HCE_LANES-1:0] on_ramp_s23;
  reg [HCE_LANE_BITS-1:0] first_s23;

  reg [HCE_LANES*GW-1:0] target_sum_s24;
  reg [HCE_LANES*GW-1:0] target_s24;
  reg [HCE_LANES-1:0] new_s24;
  reg [HCE_LANES-1:0] target_sel_s24;
  reg [HCE_LANES-1:0] on_ramp_s24;
  reg [HCE_LANE_BITS-1:0] first_s24;
  reg [HCE_LANES-1:0] sel_next;

  always @* begin
    case (commit_lane)
      2'd0:    sel_next = 4'b0000;
      2'd1:    sel_next = 4'b0001;
      2'd2:    sel_next = 4'b0011;
      default: sel_next = 4'b0111;
    endcase
  end

  wire [COUNT_WIDTH-1:0] old_count = lane_count(remain_q);
  wire [COUNT_WIDTH-1:0] new_count = lane_count(rec_ramp);

  genvar lane;
  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane_flags
      localparam [HCE_LANE_BITS-1:0] LANE = lane;
      wire [HCE_LANE_BITS-1:0] distance = LANE - commit_lane;
      wire is_new = load & ~sel_next[lane];
      wire [AW-1:0] target_sum = target_sum_q[distance*AW+:AW];
      wire unused_target_fraction = &{1'b0, target_sum[FRAC_DROP-1:0]};

      always @(posedge clk) begin
        new_s23[lane] <= is_new;
        target_sel_s23[lane] <= is_new & ~ramped;
        target_sum_s23[lane*GW+:GW] <= target_sum[AW-1:FRAC_DROP];
        target_s23[lane*GW+:GW] <= is_new ? rec_target : target_q;
        on_ramp_s23[lane] <= is_new ? ({1'b0, distance} < new_count) : ({1'b0, LANE} < old_count);
      end
    end
  endgenerate

  always @(posedge clk) begin
    first_s23      <= load ? commit_lane : {HCE_LANE_BITS{1'b0}};
    first_s24      <= first_s23;
    new_s24        <= new_s23;
    target_sel_s24 <= target_sel_s23;
    target_sum_s24 <= target_sum_s23;
    target_s24     <= target_s23;
    on_ramp_s24    <= on_ramp_s23;
  end

  // ==========================================================================
  // Lane gains, registered at E(m + 25)
  // ==========================================================================
  genvar j;
  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane
      wire [HCE_LANES*GW-1:0] fresh;
      reg [GW-1:0] level;

      for (j = 0; j < HCE_LANES; j = j + 1) begin : g_first
        localparam PAIR = (j <= lane) ? pair_index(j, lane) : pair_index(lane, lane);
        assign fresh[j*GW+:GW] = pair_s24[PAIR*GW+:GW];
      end

      always @* begin
        if (target_sel_s24[lane]) begin
          level = target_sum_s24[lane*GW+:GW];
        end else if (new_s24[lane]) begin
          level = fresh[first_s24*GW+:GW];
        end else begin
          level = pair_s24[pair_index(lane, lane)*GW+:GW];
        end
      end

      always @(posedge clk) begin
        gain_s25[lane*GW+:GW] <= on_ramp_s24[lane] ? level : target_s24[lane*GW+:GW];
      end
    end
  endgenerate

endmodule
