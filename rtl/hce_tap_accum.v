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

  localparam STEP_WIDTH = HCE_RATE_WIDTH + HCE_LANE_BITS;
  localparam FRAC_DROP = HCE_DELAY_FRAC - HCE_MU_WIDTH;
  localparam POS_WIDTH = HCE_DELAY_WIDTH - FRAC_DROP;
  localparam [HCE_DELAY_WIDTH-1:0] DELAY_MAX = {HCE_DELAY_WIDTH{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire pend_valid;
  input wire pend_load_delay;
  input wire pend_load_rate;
  input wire pend_load_offset;
  input wire [HCE_DELAY_WIDTH-1:0] pend_delay;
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

  // ==========================================================================
  // Tap state
  // ==========================================================================
  reg  [         HCE_DELAY_WIDTH-1:0] delay_q;
  reg  [          HCE_RATE_WIDTH-1:0] rate_q;
  reg  [              STEP_WIDTH-1:0] rate3_q;
  reg  [OUTPUTS*HCE_OFFSET_WIDTH-1:0] offset_q;
  reg                                 lanes_valid_q;

  // ==========================================================================
  // Precompute from the pending record
  // ==========================================================================
  // The record is stable for eight clocks before the commit pulse, and the
  // rate only changes at commits, so three register stages settle in time.
  reg  [          HCE_RATE_WIDTH-1:0] next_rate_q;
  reg  [              STEP_WIDTH-1:0] next_rate3_q;
  reg  [              STEP_WIDTH-1:0] commit_step1_q;
  reg  [              STEP_WIDTH-1:0] commit_step2_q;
  reg  [              STEP_WIDTH-1:0] commit_step3_q;

  wire [              STEP_WIDTH-1:0] rate_x1 = times1(rate_q);
  wire [              STEP_WIDTH-1:0] rate_x2 = times2(rate_q);
  wire [              STEP_WIDTH-1:0] rate_x4 = times4(rate_q);
  wire [              STEP_WIDTH-1:0] next_x1 = times1(next_rate_q);
  wire [              STEP_WIDTH-1:0] next_x2 = times2(next_rate_q);
  wire [              STEP_WIDTH-1:0] next_x4 = times4(next_rate_q);

  always @(posedge clk) begin
    if (pend_valid) begin
      next_rate_q  <= pend_load_rate ? pend_rate : rate_q;
      next_rate3_q <= next_x1 + next_x2;
    end
  end

  // Advance over a commit clock, j * R + (4 - j) * R', or (4 - j) * R' alone
  always @(posedge clk) begin
    if (pend_valid) begin
      commit_step1_q <= pend_load_delay ? next_rate3_q : rate_x1 + next_rate3_q;
      commit_step2_q <= pend_load_delay ? next_x2 : rate_x2 + next_x2;
      commit_step3_q <= pend_load_delay ? next_x1 : rate3_q + next_x1;
    end
  end

  // ==========================================================================
  // Accumulator loop
  // ==========================================================================
  reg [STEP_WIDTH-1:0] commit_step;
  reg [STEP_WIDTH-1:0] restart_step;

  // Step selection by commit lane
  always @* begin
    case (commit_lane)
      2'd0: begin
        commit_step  = next_x4;
        restart_step = next_x4;
      end
      2'd1: begin
        commit_step  = commit_step1_q;
        restart_step = next_rate3_q;
      end
      2'd2: begin
        commit_step  = commit_step2_q;
        restart_step = next_x2;
      end
      default: begin
        commit_step  = commit_step3_q;
        restart_step = next_x1;
      end
    endcase
  end

  // Every sum saturates from its own base and step in the same clock, so a
  // commit that loads a delay near a bound clamps from the new base and not
  // from the old accumulator. The lane selects among finished sums where it
  // can, to keep it off the adders.
  wire [  HCE_DELAY_WIDTH-1:0] run_sum;
  wire                         run_over;
  wire                         run_under;
  wire [  HCE_DELAY_WIDTH-1:0] commit_base = pend_load_delay ? pend_delay : delay_q;
  wire [  HCE_DELAY_WIDTH-1:0] commit_sum;
  wire                         commit_over;
  wire                         commit_under;
  wire [3*HCE_DELAY_WIDTH-1:0] lead_sums;
  wire [                  2:0] lead_outs;
  reg  [  HCE_DELAY_WIDTH-1:0] lead_sum;
  reg                          lead_out;
  wire [  HCE_DELAY_WIDTH-1:0] restart_base;
  wire [  HCE_DELAY_WIDTH-1:0] restart_sum;
  wire                         unused_restart_over;
  wire                         unused_restart_under;

  // A base of A + j * R that clamps restarts from the bound it hit. Only a
  // positive rate reaches the top and only a negative one the bottom.
  assign restart_base = rate_q[HCE_RATE_WIDTH-1] ? {HCE_DELAY_WIDTH{1'b0}} : DELAY_MAX;

  hce_tap_dsum u_run (
      .base (delay_q),
      .step (rate_x4),
      .sum  (run_sum),
      .over (run_over),
      .under(run_under)
  );

  hce_tap_dsum u_commit (
      .base (commit_base),
      .step (commit_step),
      .sum  (commit_sum),
      .over (commit_over),
      .under(commit_under)
  );

  // A + j * R for the three lanes past lane 0
  genvar lead;
  generate
    for (lead = 1; lead < HCE_LANES; lead = lead + 1) begin : g_lead
      wire [STEP_WIDTH-1:0] step = (lead == 1) ? rate_x1 : ((lead == 2) ? rate_x2 : rate3_q);
      wire over;
      wire under;

      hce_tap_dsum u_lead (
          .base (delay_q),
          .step (step),
          .sum  (lead_sums[(lead-1)*HCE_DELAY_WIDTH+:HCE_DELAY_WIDTH]),
          .over (over),
          .under(under)
      );

      assign lead_outs[lead-1] = over | under;
    end
  endgenerate

  always @* begin
    case (commit_lane)
      2'd0: begin
        lead_sum = delay_q;
        lead_out = 1'b0;
      end
      2'd1: begin
        lead_sum = lead_sums[0+:HCE_DELAY_WIDTH];
        lead_out = lead_outs[0];
      end
      2'd2: begin
        lead_sum = lead_sums[HCE_DELAY_WIDTH+:HCE_DELAY_WIDTH];
        lead_out = lead_outs[1];
      end
      default: begin
        lead_sum = lead_sums[2*HCE_DELAY_WIDTH+:HCE_DELAY_WIDTH];
        lead_out = lead_outs[2];
      end
    endcase
  end

  hce_tap_dsum u_restart (
      .base (restart_base),
      .step (restart_step),
      .sum  (restart_sum),
      .over (unused_restart_over),
      .under(unused_restart_under)
  );

  // Next state and clamp flag
  wire restart = ~pend_load_delay & lead_out;
  wire [HCE_DELAY_WIDTH-1:0] delay_next = ~commit ? run_sum : (restart ? restart_sum : commit_sum);
  wire clamp_next = ~commit ? (run_over | run_under) : (commit_over | commit_under | restart);
  wire [HCE_DELAY_WIDTH-1:0] new_base = pend_load_delay ? pend_delay : lead_sum;
  wire [HCE_DELAY_WIDTH-1:0] new_delay = commit ? new_base : delay_q;

  // Array offsets, taken as 8.0 above 8.0
  wire [OUTPUTS*HCE_OFFSET_WIDTH-1:0] offset_load;
  wire offset_commit = commit & pend_load_offset & (OUTPUTS == 2);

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q       <= {HCE_DELAY_WIDTH{1'b0}};
      rate_q        <= {HCE_RATE_WIDTH{1'b0}};
      rate3_q       <= {STEP_WIDTH{1'b0}};
      offset_q      <= {OUTPUTS * HCE_OFFSET_WIDTH{1'b0}};
      lanes_valid_q <= 1'b0;
    end else begin
      delay_q       <= delay_next;
      lanes_valid_q <= 1'b1;
      if (commit) begin
        rate_q  <= next_rate_q;
        rate3_q <= next_rate3_q;
      end
      if (offset_commit) begin
        offset_q <= offset_load;
      end
    end
  end

  // ==========================================================================
  // Lane bases, registered at E(m + 3)
  // ==========================================================================
  reg [         HCE_DELAY_WIDTH-1:0] old_delay_s3;
  reg [         HCE_DELAY_WIDTH-1:0] new_delay_s3;
  reg [          HCE_RATE_WIDTH-1:0] old_rate_s3;
  reg [              STEP_WIDTH-1:0] old_rate3_s3;
  reg [OUTPUTS*HCE_OFFSET_WIDTH-1:0] old_offset_s3;
  reg [           HCE_LANE_BITS-1:0] first_s3;
  reg [               HCE_LANES-1:0] sel_s3;
  reg                                clamp_s3;

  // Lanes before the commit lane keep the old set
  reg [               HCE_LANES-1:0] sel_next;
  always @* begin
    case (commit_lane)
      2'd0:    sel_next = 4'b0000;
      2'd1:    sel_next = 4'b0001;
      2'd2:    sel_next = 4'b0011;
      default: sel_next = 4'b0111;
    endcase
  end

  always @(posedge clk) begin
    old_delay_s3  <= delay_q;
    new_delay_s3  <= new_delay;
    old_rate_s3   <= rate_q;
    old_rate3_s3  <= rate3_q;
    old_offset_s3 <= offset_q;
    first_s3      <= commit ? commit_lane : {HCE_LANE_BITS{1'b0}};
    sel_s3        <= commit ? sel_next : {HCE_LANES{1'b0}};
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
  reg  [               HCE_LANES*POS_WIDTH-1:0] position_s4;
  reg  [OUTPUTS*HCE_LANES*HCE_OFFSET_WIDTH-1:0] offset_s4;
  wire [               HCE_LANES*FRAC_DROP-1:0] lane_fraction;
  wire [                         HCE_LANES-1:0] lane_clamp;
  reg  [                         HCE_LANES-1:0] lane_clamp_s4;
  reg  [                     HCE_LANE_BITS-1:0] first_s4;
  reg  [                         HCE_LANES-1:0] sel_s4;
  reg                                           clamp_s4;

  genvar lane;
  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane
      localparam [HCE_LANE_BITS-1:0] LANE = lane;

      // The state registers already hold the new rate and offsets
      wire use_old = sel_s3[lane];
      wire [HCE_LANE_BITS-1:0] multiple = use_old ? LANE : LANE - first_s3;
      wire [HCE_DELAY_WIDTH-1:0] base = use_old ? old_delay_s3 : new_delay_s3;
      wire [HCE_RATE_WIDTH-1:0] rate = use_old ? old_rate_s3 : rate_q;
      wire [STEP_WIDTH-1:0] rate3 = use_old ? old_rate3_s3 : rate3_q;
      reg [STEP_WIDTH-1:0] step;
      wire [HCE_DELAY_WIDTH-1:0] sum;
      wire over;
      wire under;

      always @* begin
        case (multiple)
          2'd0:    step = {STEP_WIDTH{1'b0}};
          2'd1:    step = times1(rate);
          2'd2:    step = times2(rate);
          default: step = rate3;
        endcase
      end

      hce_tap_dsum u_lane (
          .base (base),
          .step (step),
          .sum  (sum),
          .over (over),
          .under(under)
      );

      assign lane_fraction[lane*FRAC_DROP+:FRAC_DROP] = sum[FRAC_DROP-1:0];
      assign lane_clamp[lane] = over | under;

      always @(posedge clk) begin
        position_s4[lane*POS_WIDTH+:POS_WIDTH] <= sum[HCE_DELAY_WIDTH-1:FRAC_DROP];
      end

      for (o = 0; o < OUTPUTS; o = o + 1) begin : g_output
        localparam FIELD = o * HCE_OFFSET_WIDTH;
        always @(posedge clk) begin
          offset_s4[(o*HCE_LANES+lane)*HCE_OFFSET_WIDTH+:HCE_OFFSET_WIDTH] <=
              use_old ? old_offset_s3[FIELD+:HCE_OFFSET_WIDTH] : offset_q[FIELD+:HCE_OFFSET_WIDTH];
        end
      end
    end
  endgenerate

  wire unused_lane_fraction = &{1'b0, lane_fraction};

  always @(posedge clk) begin
    first_s4 <= first_s3;
    sel_s4   <= sel_s3;
  end

  // Lane flags are held low until the lane bases come from reset state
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
