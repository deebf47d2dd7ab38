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
  localparam SW = HCE_RATE_WIDTH + 4;
  localparam OW = OUTPUTS * HCE_OFFSET_WIDTH;
  localparam ALT_COUNT = 2 * HCE_LANES + 1;
  localparam LOOP_SUMS = 3 * HCE_LANES;
  localparam PAIR_COUNT = 10;
  localparam FAR_COUNT = LOOP_SUMS + PAIR_COUNT;
  localparam LOW = 24;
  localparam STEP_HIGH = SW - LOW;
  localparam UPPER = DW - LOW - STEP_HIGH;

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
  output wire [OUTPUTS*HCE_LANES*HCE_INT_WIDTH-1:0] n_s5;
  output wire [OUTPUTS*HCE_LANES*HCE_MU_WIDTH-1:0] mu_s5;
  output wire [HCE_LANE_BITS-1:0] first_s5;
  output wire [HCE_LANES-1:0] sel_s5;
  output wire [HCE_LANES-1:0] lead_s5;
  output wire clamp_s5;

  // ==========================================================================
  // Tap state
  // ==========================================================================
  reg [DW-1:0] delay_q;
  reg [OW-1:0] offset_q;

  // ==========================================================================
  // Pending offsets, captured while the record is valid
  // ==========================================================================
  reg load_offset_q;
  reg [OW-1:0] offset_load_q;

  wire [OW-1:0] offset_load;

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
      load_offset_q <= pend_load_offset & (OUTPUTS == 2);
      offset_load_q <= offset_load;
    end
  end

  // ==========================================================================
  // Rate multiples and step sums
  // ==========================================================================
  wire rate_negative;
  wire [SW-1:0] run_step;
  wire [HCE_LANES*SW-1:0] commit_steps;
  wire [HCE_LANES*SW-1:0] after_steps;
  wire [3*SW-1:0] lead_steps;
  wire [PAIR_COUNT*SW-1:0] pair_steps;
  wire [HCE_LANES*HCE_LANES*SW-1:0] after_lane_steps;
  wire [(ALT_COUNT-1)*SW-1:0] restart_steps;

  hce_tap_steps u_steps (
      .clk             (clk),
      .rst_n           (rst_n),
      .pend_valid      (pend_valid),
      .pend_load_rate  (pend_load_rate),
      .pend_rate       (pend_rate),
      .commit          (commit),
      .rate_negative   (rate_negative),
      .run_step        (run_step),
      .commit_steps    (commit_steps),
      .after_steps     (after_steps),
      .lead_steps      (lead_steps),
      .pair_steps      (pair_steps),
      .after_lane_steps(after_lane_steps),
      .restart_steps   (restart_steps)
  );

  // ==========================================================================
  // Load and restart values
  // ==========================================================================
  wire load_delay_q;
  wire [ALT_COUNT*DW-1:0] alt_q;
  wire [ALT_COUNT-1:0] alt_out_q;
  wire [ALT_COUNT-1:0] loop_out_q;

  hce_tap_restart u_restart (
      .clk            (clk),
      .pend_valid     (pend_valid),
      .pend_load_delay(pend_load_delay),
      .pend_delay     (pend_delay),
      .rate_negative  (rate_negative),
      .restart_steps  (restart_steps),
      .load_delay_q   (load_delay_q),
      .alt_q          (alt_q),
      .alt_out_q      (alt_out_q),
      .loop_out_q     (loop_out_q)
  );

  // A lane is at most three samples past the commit, the loop at least one
  // and the clock after the commit at least five
  wire unused_alt_flags = &{1'b0, loop_out_q[0], loop_out_q[ALT_COUNT-1:HCE_LANES+1]};

  // ==========================================================================
  // Two-clock sums of the accumulator
  // ==========================================================================
  // A(c + 1) is summed from A(c - 1). Between commits this is A(c - 1) + 8 R,
  // which clamps exactly where two steps of 4 R do, because both steps move
  // the same way. The same sums from A(c - 2) predict whether A(c) + j * R
  // clamps. Commits are at least 16 clocks apart, so the rate cannot change
  // between the two clocks of a sum.
  wire [FAR_COUNT*SW-1:0] far_steps = {pair_steps, lead_steps, after_steps, commit_steps, run_step};
  wire [FAR_COUNT*DW-1:0] far_sum;
  wire [FAR_COUNT-1:0] far_out;
  wire [STEP_HIGH-1:0] far_middle_q;
  wire [UPPER-1:0] far_upper_q;
  wire [UPPER-1:0] far_upper_inc_q;
  wire [UPPER-1:0] far_upper_dec_q;
  wire far_upper_ones_q;
  wire far_upper_zero_q;

  hce_tap_loop_sums #(
      .COUNT(FAR_COUNT),
      .LOW  (LOW)
  ) u_loop_sums (
      .clk             (clk),
      .rst_n           (rst_n),
      .delay_q         (delay_q),
      .steps           (far_steps),
      .sums            (far_sum),
      .sums_out        (far_out),
      .far_middle_q    (far_middle_q),
      .far_upper_q     (far_upper_q),
      .far_upper_inc_q (far_upper_inc_q),
      .far_upper_dec_q (far_upper_dec_q),
      .far_upper_ones_q(far_upper_ones_q),
      .far_upper_zero_q(far_upper_zero_q)
  );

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
      delay_q     <= {DW{1'b0}};
      offset_q    <= {OW{1'b0}};
      lead_out_q  <= {HCE_LANES{1'b0}};
      after_q     <= 1'b0;
      after_alt_q <= 1'b0;
      after_hot_q <= {HCE_LANES{1'b0}};
    end else begin
      delay_q     <= delay_next;
      lead_out_q  <= {far_out[LOOP_SUMS-1:LOOP_SUMS-3], run_out};
      after_q     <= commit;
      after_alt_q <= loop_alt[commit_lane];
      after_hot_q <= lane_hot;
      if (commit & load_offset_q) begin
        offset_q <= offset_load_q;
      end
    end
  end

  // ==========================================================================
  // Lane sums and lane delays
  // ==========================================================================
  hce_tap_lanes #(
      .OUTPUTS(OUTPUTS),
      .LOW    (LOW)
  ) u_lanes (
      .clk             (clk),
      .rst_n           (rst_n),
      .commit          (commit),
      .commit_lane     (commit_lane),
      .commit_alt      (loop_alt[commit_lane]),
      .delay_low_q     (delay_q[LOW-1:0]),
      .clamp_next      (clamp_next),
      .after_q         (after_q),
      .after_alt_q     (after_alt_q),
      .after_lane_steps(after_lane_steps),
      .far_middle_q    (far_middle_q),
      .far_upper_q     (far_upper_q),
      .far_upper_inc_q (far_upper_inc_q),
      .far_upper_dec_q (far_upper_dec_q),
      .far_upper_ones_q(far_upper_ones_q),
      .far_upper_zero_q(far_upper_zero_q),
      .pair_sums       (far_sum[LOOP_SUMS*DW+:PAIR_COUNT*DW]),
      .pair_outs       (far_out[LOOP_SUMS+:PAIR_COUNT]),
      .alt_q           (alt_q[0+:(ALT_COUNT-1)*DW]),
      .alt_out_q       (alt_out_q[0+:ALT_COUNT-1]),
      .load_offset_q   (load_offset_q),
      .offset_load_q   (offset_load_q),
      .offset_q        (offset_q),
      .n_s5            (n_s5),
      .mu_s5           (mu_s5),
      .first_s5        (first_s5),
      .sel_s5          (sel_s5),
      .lead_s5         (lead_s5),
      .clamp_s5        (clamp_s5)
  );

endmodule
