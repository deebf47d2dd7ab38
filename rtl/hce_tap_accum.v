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
    clamp_s5
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DW = HCE_DELAY_WIDTH;
  localparam STEP_WIDTH = HCE_RATE_WIDTH + HCE_LANE_BITS;
  localparam LEAD_WIDTH = STEP_WIDTH + 1;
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

  function [LEAD_WIDTH-1:0] widen;
    input [STEP_WIDTH-1:0] step;
    begin
      widen = {step[STEP_WIDTH-1], step};
    end
  endfunction

  // ==========================================================================
  // Tap state
  // ==========================================================================
  reg  [            DW-1:0] delay_q;
  reg  [HCE_RATE_WIDTH-1:0] rate_q;
  reg  [    STEP_WIDTH-1:0] rate3_q;
  reg  [    LEAD_WIDTH-1:0] rate5_q;
  reg  [    LEAD_WIDTH-1:0] rate6_q;
  reg  [    LEAD_WIDTH-1:0] rate7_q;
  reg  [            OW-1:0] offset_q;
  reg                       lanes_valid_q;

  wire [    STEP_WIDTH-1:0] rate_x1 = times1(rate_q);
  wire [    STEP_WIDTH-1:0] rate_x2 = times2(rate_q);
  wire [    STEP_WIDTH-1:0] rate_x4 = times4(rate_q);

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

  // ==========================================================================
  // Steps over a commit clock
  // ==========================================================================
  // The lane j of a commit and a lane k from j onwards are j * R + (k - j) * R'
  // from lane 0 of the clock. A commit clock advances by j * R + (4 - j) * R'.
  // Every step sum takes two clocks, the low half and its carry first, so
  // that no stage holds a whole carry chain. The operands hold still while
  // the record is pending.
  localparam SUMS = 9;
  localparam LW = LEAD_WIDTH;

  wire [      SUMS*LW-1:0] sum_a;
  wire [      SUMS*LW-1:0] sum_b;
  wire  [      SUMS*LW-1:0] sum_q;

  wire [   STEP_WIDTH-1:0] next_rate3_q;
  wire [           LW-1:0] next_rate5_q;
  wire [           LW-1:0] next_rate6_q;
  wire [           LW-1:0] next_rate7_q;
  wire [   STEP_WIDTH-1:0] step_1_1_q;
  wire [   STEP_WIDTH-1:0] step_1_2_q;
  wire [   STEP_WIDTH-1:0] step_2_1_q;
  wire [   STEP_WIDTH-1:0] commit_step1_q;
  wire [   STEP_WIDTH-1:0] commit_step3_q;

  assign sum_a = {
    widen(rate3_q),
    widen(rate_x1),
    widen(rate_x2),
    widen(rate_x1),
    widen(rate_x1),
    widen(next_x4),
    widen(next_x4),
    widen(next_x4),
    widen(next_x1)
  };

  assign sum_b = {
    widen(next_x1),
    widen(next_rate3_q),
    widen(next_x1),
    widen(next_x2),
    widen(next_x1),
    widen(next_rate3_q),
    widen(next_x2),
    widen(next_x1),
    widen(next_x2)
  };

  hce_tap_split_add #(
      .WIDTH(LW),
      .COUNT(SUMS)
  ) u_sums (
      .clk      (clk),
      .add_a    (sum_a),
      .add_b    (sum_b),
      .add_sum_q(sum_q)
  );

  // 3 R' settles first and feeds 7 R' and R + 3 R'
  assign next_rate3_q = sum_q[0*LW+:STEP_WIDTH];
  assign next_rate5_q = sum_q[1*LW+:LW];
  assign next_rate6_q = sum_q[2*LW+:LW];
  assign next_rate7_q = sum_q[3*LW+:LW];
  assign step_1_1_q = sum_q[4*LW+:STEP_WIDTH];
  assign step_1_2_q = sum_q[5*LW+:STEP_WIDTH];
  assign step_2_1_q = sum_q[6*LW+:STEP_WIDTH];
  assign commit_step1_q = sum_q[7*LW+:STEP_WIDTH];
  assign commit_step3_q = sum_q[8*LW+:STEP_WIDTH];

  // The top bit of a sum that fits a step is a copy
  wire unused_step_tops = &{
    1'b0,
    sum_q[0*LW+STEP_WIDTH],
    sum_q[4*LW+STEP_WIDTH],
    sum_q[5*LW+STEP_WIDTH],
    sum_q[6*LW+STEP_WIDTH],
    sum_q[7*LW+STEP_WIDTH],
    sum_q[8*LW+STEP_WIDTH]
  };

  wire [STEP_WIDTH-1:0] commit_step2 = {step_1_1_q[STEP_WIDTH-2:0], 1'b0};

  // ==========================================================================
  // Values that do not depend on the accumulator
  // ==========================================================================
  // A load restarts from the loaded delay D, and a base A + j * R that clamps
  // restarts from the bound it hit. Only a positive rate reaches the top and
  // only a negative one the bottom. Both are summed as D + d * R' for d = 1
  // to 4 over three clocks, the low and middle parts of the step first, and
  // saturated in the third.
  localparam ALT_COUNT = HCE_LANES + 1;
  localparam SPLIT = STEP_WIDTH / 2;
  localparam MID = STEP_WIDTH - SPLIT;
  localparam HW = DW - STEP_WIDTH;

  wire [DW-1:0] restart_base = rate_q[HCE_RATE_WIDTH-1] ? {DW{1'b0}} : DELAY_MAX;
  wire [HCE_LANES*STEP_WIDTH-1:0] alt_steps = {next_x4, next_rate3_q, next_x2, next_x1};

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

  genvar d;
  genvar w;
  generate
    for (d = 1; d < ALT_COUNT; d = d + 1) begin : g_alt_sum
      wire [STEP_WIDTH-1:0] step = alt_steps[(d-1)*STEP_WIDTH+:STEP_WIDTH];
      wire negative = step[STEP_WIDTH-1];

      // w = 0 sums from the loaded delay, w = 1 from the restart bound
      for (w = 0; w < 2; w = w + 1) begin : g_base
        wire [DW-1:0] base = (w == 1) ? restart_base : load_value_q;
        wire [HW-1:0] high = base[DW-1:STEP_WIDTH];
        reg [SPLIT:0] low_q;
        reg [SPLIT-1:0] low_s2_q;
        reg [MID:0] mid_q;

        always @(posedge clk) begin
          low_q <= {1'b0, base[SPLIT-1:0]} + {1'b0, step[SPLIT-1:0]};
          low_s2_q <= low_q[SPLIT-1:0];
          mid_q <= {1'b0, base[STEP_WIDTH-1:SPLIT]} + {1'b0, step[STEP_WIDTH-1:SPLIT]}
              + {{MID{1'b0}}, low_q[SPLIT]};
        end

        wire up = mid_q[MID] & ~negative;
        wire down = ~mid_q[MID] & negative;
        wire over = up & (&high);
        wire under = down & ~(|high);
        wire [HW-1:0] high_sum = up ? high + 1'b1 : (down ? high - 1'b1 : high);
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

  // A lane is at most three samples past the commit, and the loop at least one
  wire unused_alt_flags = &{1'b0, alt_out_q[HCE_LANES], loop_out_q[0]};

  // ==========================================================================
  // Accumulator loop
  // ==========================================================================
  // Every sum saturates from its own base and step in the same clock. The
  // commit lane and the commit pulse only select among finished sums, because
  // they arrive late through a wide fan-out.
  wire [DW-1:0] run_sum;
  wire run_over;
  wire run_under;
  wire [HCE_LANES*DW-1:0] commit_sums;
  wire [HCE_LANES-1:0] commit_outs;
  wire [HCE_LANES*STEP_WIDTH-1:0] commit_steps = {
    commit_step3_q, commit_step2, commit_step1_q, next_x4
  };

  hce_tap_dsum u_run (
      .base (delay_q),
      .step (rate_x4),
      .sum  (run_sum),
      .over (run_over),
      .under(run_under)
  );

  genvar j;
  generate
    for (j = 0; j < HCE_LANES; j = j + 1) begin : g_commit
      wire over;
      wire under;

      hce_tap_dsum u_commit (
          .base (delay_q),
          .step (commit_steps[j*STEP_WIDTH+:STEP_WIDTH]),
          .sum  (commit_sums[j*DW+:DW]),
          .over (over),
          .under(under)
      );

      assign commit_outs[j] = over | under;
    end
  endgenerate

  // Clamp of A + j * R, predicted a clock ahead as the clamp of the previous
  // A plus (4 + j) * R. Commits are always more than one clock apart, so the
  // clock before a commit runs on the same rate.
  reg [HCE_LANES-1:1] lead_out_q;
  wire [HCE_LANES-1:1] lead_out_next;
  wire [(HCE_LANES-1)*LEAD_WIDTH-1:0] lead_steps = {rate7_q, rate6_q, rate5_q};

  generate
    for (j = 1; j < HCE_LANES; j = j + 1) begin : g_lead
      wire [DW-1:0] unused_sum;
      wire over;
      wire under;

      hce_tap_dsum #(
          .STEP_WIDTH(LEAD_WIDTH)
      ) u_lead (
          .base (delay_q),
          .step (lead_steps[(j-1)*LEAD_WIDTH+:LEAD_WIDTH]),
          .sum  (unused_sum),
          .over (over),
          .under(under)
      );

      assign lead_out_next[j] = over | under;
    end
  endgenerate

  wire [HCE_LANES-1:0] use_alt = {lead_out_q, 1'b0} | {HCE_LANES{load_delay_q}};
  wire [HCE_LANE_BITS-1:0] remain_lanes = -commit_lane;
  wire [HCE_LANE_BITS:0] remain = (commit_lane == 2'd0) ? HCE_LANES : {1'b0, remain_lanes};

  // One-hot selects, so that a single and-or level follows the sums
  wire [HCE_LANES-1:0] lane_hot = {{(HCE_LANES - 1) {1'b0}}, 1'b1} << commit_lane;
  wire sel_run = ~commit;
  wire sel_alt = commit & use_alt[commit_lane];
  wire [HCE_LANES-1:0] sel_commit = {HCE_LANES{commit}} & lane_hot & ~use_alt;
  wire [DW-1:0] alt_loop = alt_q[remain*DW+:DW];

  reg [DW-1:0] delay_next;
  reg clamp_next;
  integer lane_index;

  always @* begin
    delay_next = ({DW{sel_run}} & run_sum) | ({DW{sel_alt}} & alt_loop);
    clamp_next = (sel_run & (run_over | run_under)) | (sel_alt & loop_out_q[remain]);
    for (lane_index = 0; lane_index < HCE_LANES; lane_index = lane_index + 1) begin
      delay_next = delay_next | ({DW{sel_commit[lane_index]}} & commit_sums[lane_index*DW+:DW]);
      clamp_next = clamp_next | (sel_commit[lane_index] & commit_outs[lane_index]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q       <= {DW{1'b0}};
      rate_q        <= {HCE_RATE_WIDTH{1'b0}};
      rate3_q       <= {STEP_WIDTH{1'b0}};
      rate5_q       <= {LEAD_WIDTH{1'b0}};
      rate6_q       <= {LEAD_WIDTH{1'b0}};
      rate7_q       <= {LEAD_WIDTH{1'b0}};
      offset_q      <= {OW{1'b0}};
      lead_out_q    <= {(HCE_LANES - 1) {1'b0}};
      lanes_valid_q <= 1'b0;
    end else begin
      delay_q       <= delay_next;
      lead_out_q    <= lead_out_next;
      lanes_valid_q <= 1'b1;
      if (commit) begin
        rate_q  <= next_rate_q;
        rate3_q <= next_rate3_q;
        rate5_q <= next_rate5_q;
        rate6_q <= next_rate6_q;
        rate7_q <= next_rate7_q;
      end
      if (commit & load_offset_q) begin
        offset_q <= offset_load_q;
      end
    end
  end

  // ==========================================================================
  // Lane sums, registered at E(m + 3)
  // ==========================================================================
  // Every lane delay that a commit can give is summed from the accumulator
  // here, and the next clock only selects. The lane k under commit lane j is
  // A + k * R for k < j, A + j * R + (k - j) * R' from j onwards, and
  // alt_q[k - j] after a load or a restart.
  localparam PAIR_COUNT = 10;

  // Pairs (j, k) in the order (0, 0) (0, 1) (0, 2) (0, 3) (1, 1) (1, 2)
  // (1, 3) (2, 2) (2, 3) (3, 3). The pairs (k, k) are also the old lanes.
  function integer pair_index;
    input integer first;
    input integer column;
    begin
      pair_index = first * HCE_LANES - (first * (first - 1)) / 2 + column - first;
    end
  endfunction

  wire [PAIR_COUNT*STEP_WIDTH-1:0] pair_steps = {
    rate3_q,
    step_2_1_q,
    rate_x2,
    step_1_2_q,
    step_1_1_q,
    rate_x1,
    next_rate3_q,
    next_x2,
    next_x1,
    {STEP_WIDTH{1'b0}}
  };

  reg [PAIR_COUNT*POS_WIDTH-1:0] pair_s3;
  reg [PAIR_COUNT-1:0] pair_out_s3;

  genvar pair;
  generate
    for (pair = 0; pair < PAIR_COUNT; pair = pair + 1) begin : g_pair
      wire [DW-1:0] sum;
      wire over;
      wire under;
      wire unused_fraction = &{1'b0, sum[FRAC_DROP-1:0]};

      hce_tap_dsum u_pair (
          .base (delay_q),
          .step (pair_steps[pair*STEP_WIDTH+:STEP_WIDTH]),
          .sum  (sum),
          .over (over),
          .under(under)
      );

      always @(posedge clk) begin
        pair_s3[pair*POS_WIDTH+:POS_WIDTH] <= sum[DW-1:FRAC_DROP];
        pair_out_s3[pair]                  <= over | under;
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
        alt_sel_s3[lane]                  <= is_new & use_alt[commit_lane];
        alt_s3[lane*POS_WIDTH+:POS_WIDTH] <= alt[DW-1:FRAC_DROP];
        alt_out_s3[lane]                  <= alt_out_q[{1'b0, distance}];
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
  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_position
      for (o = 0; o < OUTPUTS; o = o + 1) begin : g_output
        localparam ELEMENT = o * HCE_LANES + lane;
        wire [POS_WIDTH:0] position =
            {1'b0, position_s4[lane*POS_WIDTH+:POS_WIDTH]}
            + {{(POS_WIDTH + 1 - HCE_OFFSET_WIDTH){1'b0}},
               offset_s4[ELEMENT*HCE_OFFSET_WIDTH+:HCE_OFFSET_WIDTH]};

        always @(posedge clk) begin
          n_s5[ELEMENT*HCE_INT_WIDTH+:HCE_INT_WIDTH] <= position[POS_WIDTH-:HCE_INT_WIDTH];
          mu_s5[ELEMENT*HCE_MU_WIDTH+:HCE_MU_WIDTH]  <= position[HCE_MU_WIDTH-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    first_s5 <= first_s4;
    sel_s5   <= sel_s4;
  end

endmodule
