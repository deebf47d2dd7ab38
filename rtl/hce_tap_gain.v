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
    gain_s25
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = HCE_GAIN_ACC_WIDTH;
  localparam GW = HCE_GAIN_WIDTH;
  localparam RW = HCE_RAMP_WIDTH;
  localparam COUNT_WIDTH = HCE_LANE_BITS + 1;
  localparam [COUNT_WIDTH-1:0] ALL_LANES = HCE_LANES;

  input wire clk;
  input wire rst_n;
  input wire rec_load_gain;
  input wire [GW-1:0] rec_target;
  input wire [AW-1:0] rec_step;
  input wire [RW-1:0] rec_ramp;
  input wire commit;
  input wire [HCE_LANE_BITS-1:0] commit_lane;
  output reg [HCE_LANES*GW-1:0] gain_s25;

  // Ramp lanes among the four of a clock
  function [COUNT_WIDTH-1:0] lane_count;
    input [RW-1:0] samples;
    begin
      lane_count = (|samples[RW-1:HCE_LANE_BITS]) ? ALL_LANES : {1'b0, samples[HCE_LANE_BITS-1:0]};
    end
  endfunction

  // ==========================================================================
  // Tap state
  // ==========================================================================
  // level_q follows the ramp line at lane 0 of the clock and remain_q counts
  // the samples from there that are still on the ramp. Past the ramp the gain
  // is the target and level_q is not used.
  reg [AW-1:0] level_q;
  reg [AW-1:0] step_q;
  reg [AW-1:0] step3_q;
  reg [GW-1:0] target_q;
  reg [RW-1:0] remain_q;

  // ==========================================================================
  // Precompute from the captured record
  // ==========================================================================
  reg [AW-1:0] next_step3_q;
  reg [AW-1:0] ramped_step1_q;
  reg [AW-1:0] ramped_step2_q;
  reg [AW-1:0] ramped_step3_q;

  // Advance over a commit clock that finds lane j on the old ramp,
  // j * ST + (4 - j) * ST'
  always @(posedge clk) begin
    next_step3_q   <= rec_step + {rec_step[AW-2:0], 1'b0};
    ramped_step1_q <= step_q + next_step3_q;
    ramped_step2_q <= {step_q[AW-2:0] + rec_step[AW-2:0], 1'b0};
    ramped_step3_q <= step3_q + rec_step;
  end

  // ==========================================================================
  // Ramp loop
  // ==========================================================================
  wire load = commit & rec_load_gain;
  wire running = |remain_q[RW-1:HCE_LANE_BITS];
  wire ramped = running | (remain_q[HCE_LANE_BITS-1:0] > commit_lane);
  wire [AW-1:0] target_level = {target_q, {(AW - GW) {1'b0}}};

  reg [AW-1:0] lead_step;
  reg [AW-1:0] ramped_step;
  reg [AW-1:0] target_step;

  always @* begin
    case (commit_lane)
      2'd0: begin
        lead_step   = {AW{1'b0}};
        ramped_step = {rec_step[AW-3:0], 2'b00};
        target_step = {rec_step[AW-3:0], 2'b00};
      end
      2'd1: begin
        lead_step   = step_q;
        ramped_step = ramped_step1_q;
        target_step = next_step3_q;
      end
      2'd2: begin
        lead_step   = {step_q[AW-2:0], 1'b0};
        ramped_step = ramped_step2_q;
        target_step = {rec_step[AW-2:0], 1'b0};
      end
      default: begin
        lead_step   = step3_q;
        ramped_step = ramped_step3_q;
        target_step = rec_step;
      end
    endcase
  end

  wire [AW-1:0] loop_base = (load & ~ramped) ? target_level : level_q;
  wire [AW-1:0] loop_step = ~load ? {step_q[AW-3:0], 2'b00} : (ramped ? ramped_step : target_step);
  wire [AW-1:0] level_next = loop_base + loop_step;

  // Start value G0 at the commit sample
  wire [AW-1:0] start_level = ramped ? level_q + lead_step : target_level;

  // Ramp samples left after this clock
  wire [  RW:0] ramp_end = {1'b0, rec_ramp} + {{(RW + 1 - HCE_LANE_BITS) {1'b0}}, commit_lane};
  wire [RW-1:0] ramp_left = ramp_end[RW-1:0] - HCE_LANES;
  wire [RW-1:0] remain_after_run = running ? remain_q - HCE_LANES : {RW{1'b0}};
  wire [RW-1:0] remain_after_load = (|ramp_end[RW:HCE_LANE_BITS]) ? ramp_left : {RW{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q  <= {AW{1'b0}};
      step_q   <= {AW{1'b0}};
      step3_q  <= {AW{1'b0}};
      target_q <= {GW{1'b0}};
      remain_q <= {RW{1'b0}};
    end else begin
      level_q <= level_next;
      if (load) begin
        step_q   <= rec_step;
        step3_q  <= next_step3_q;
        target_q <= rec_target;
        remain_q <= remain_after_load;
      end else begin
        remain_q <= remain_after_run;
      end
    end
  end

  // ==========================================================================
  // Lane bases, registered at E(m + 24)
  // ==========================================================================
  reg [           AW-1:0] old_level_s24;
  reg [           AW-1:0] new_level_s24;
  reg [           AW-1:0] old_step_s24;
  reg [           AW-1:0] old_step3_s24;
  reg [           GW-1:0] old_target_s24;
  reg [  COUNT_WIDTH-1:0] old_count_s24;
  reg [  COUNT_WIDTH-1:0] new_count_s24;
  reg [HCE_LANE_BITS-1:0] first_s24;
  reg [    HCE_LANES-1:0] sel_s24;
  reg [    HCE_LANES-1:0] sel_next;

  always @* begin
    case (commit_lane)
      2'd0:    sel_next = 4'b0000;
      2'd1:    sel_next = 4'b0001;
      2'd2:    sel_next = 4'b0011;
      default: sel_next = 4'b0111;
    endcase
  end

  always @(posedge clk) begin
    old_level_s24  <= level_q;
    new_level_s24  <= load ? start_level : level_q;
    old_step_s24   <= step_q;
    old_step3_s24  <= step3_q;
    old_target_s24 <= target_q;
    old_count_s24  <= lane_count(remain_q);
    new_count_s24  <= load ? lane_count(rec_ramp) : lane_count(remain_q);
    first_s24      <= load ? commit_lane : {HCE_LANE_BITS{1'b0}};
    sel_s24        <= load ? sel_next : {HCE_LANES{1'b0}};
  end

  // ==========================================================================
  // Lane gains, registered at E(m + 25)
  // ==========================================================================
  wire [HCE_LANES*(AW-GW)-1:0] lane_fraction;

  genvar lane;
  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane
      localparam [HCE_LANE_BITS-1:0] LANE = lane;

      // The state registers already hold the new step and target
      wire use_old = sel_s24[lane];
      wire [HCE_LANE_BITS-1:0] multiple = use_old ? LANE : LANE - first_s24;
      wire [AW-1:0] base = use_old ? old_level_s24 : new_level_s24;
      wire [AW-1:0] rate = use_old ? old_step_s24 : step_q;
      wire [AW-1:0] rate3 = use_old ? old_step3_s24 : step3_q;
      wire [GW-1:0] target = use_old ? old_target_s24 : target_q;
      wire [COUNT_WIDTH-1:0] count = use_old ? old_count_s24 : new_count_s24;
      wire on_ramp = {1'b0, multiple} < count;
      reg [AW-1:0] step;
      wire [AW-1:0] level = base + step;

      always @* begin
        case (multiple)
          2'd0:    step = {AW{1'b0}};
          2'd1:    step = rate;
          2'd2:    step = {rate[AW-2:0], 1'b0};
          default: step = rate3;
        endcase
      end

      assign lane_fraction[lane*(AW-GW)+:AW-GW] = level[AW-GW-1:0];

      always @(posedge clk) begin
        gain_s25[lane*GW+:GW] <= on_ramp ? level[AW-1:AW-GW] : target;
      end
    end
  endgenerate

  wire unused_lane_fraction = &{1'b0, lane_fraction};

endmodule
