// ============================================================================
// hce_tap_nco.v  Doppler phase accumulator and lane phases
// ============================================================================

module hce_tap_nco (
    clk,
    rst_n,
    rec_load_phase,
    rec_load_freq,
    rec_phase,
    rec_freq,
    commit,
    commit_lane,
    commit_early,
    commit_lane_early,
    phase_s25
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PW = HCE_PHASE_WIDTH;
  localparam ANGLE_WIDTH = HCE_POFFSET_WIDTH;
  localparam FRAC_DROP = PW - ANGLE_WIDTH;
  localparam LW = FRAC_DROP;
  localparam ALT_COUNT = HCE_LANES + 1;
  localparam PAIR_COUNT = 10;

  input wire clk;
  input wire rst_n;
  input wire rec_load_phase;
  input wire rec_load_freq;
  input wire [PW-1:0] rec_phase;
  input wire [HCE_FREQ_WIDTH-1:0] rec_freq;
  input wire commit;
  input wire [HCE_LANE_BITS-1:0] commit_lane;
  input wire commit_early;
  input wire [HCE_LANE_BITS-1:0] commit_lane_early;
  output reg [HCE_LANES*ANGLE_WIDTH-1:0] phase_s25;

  function [PW-1:0] times2;
    input [PW-1:0] value;
    begin
      times2 = value << 1;
    end
  endfunction

  function [PW-1:0] times4;
    input [PW-1:0] value;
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
  reg [PW-1:0] freq_q;
  reg [PW-1:0] freq3_q;

  // ==========================================================================
  // Precompute from the captured record
  // ==========================================================================
  // The lane j of a commit and a lane k from j onwards are j * F + (k - j) * F'
  // from lane 0 of the clock, or P' + (k - j) * F' after a phase load.
  reg [PW-1:0] next_freq_q;
  reg [PW-1:0] next_freq3_q;

  // Every step sum takes two clocks, the low half and its carry first, so
  // that no stage holds a whole carry chain. The operands hold still while
  // the record waits in the queue.
  localparam SUMS = 10;

  wire [SUMS*PW-1:0] sum_a;
  wire [SUMS*PW-1:0] sum_b;
  wire [SUMS*PW-1:0] sum_q;

  wire [PW-1:0] rec_freq3_q;
  wire [PW-1:0] step_1_1_q;
  wire [PW-1:0] step_1_2_q;
  wire [PW-1:0] step_2_1_q;
  wire [PW-1:0] commit_step3_q;
  wire [PW-1:0] commit_step1_q;

  assign sum_a = {{4{rec_phase}}, freq_q, freq3_q, times2(freq_q), freq_q, freq_q, rec_freq};

  assign sum_b = {
    times4(next_freq_q),
    next_freq3_q,
    times2(next_freq_q),
    next_freq_q,
    next_freq3_q,
    next_freq_q,
    next_freq_q,
    times2(next_freq_q),
    next_freq_q,
    times2(rec_freq)
  };

  hce_tap_split_add #(
      .WIDTH(PW),
      .COUNT(SUMS)
  ) u_sums (
      .clk      (clk),
      .add_a    (sum_a),
      .add_b    (sum_b),
      .add_sum_q(sum_q)
  );

  // 3 F' of the record settles first and feeds F + 3 F'
  assign rec_freq3_q = sum_q[0*PW+:PW];
  assign step_1_1_q = sum_q[1*PW+:PW];
  assign step_1_2_q = sum_q[2*PW+:PW];
  assign step_2_1_q = sum_q[3*PW+:PW];
  assign commit_step3_q = sum_q[4*PW+:PW];
  assign commit_step1_q = sum_q[5*PW+:PW];

  always @(posedge clk) begin
    next_freq_q  <= rec_load_freq ? rec_freq : freq_q;
    next_freq3_q <= rec_load_freq ? rec_freq3_q : freq3_q;
  end

  wire [PW-1:0] commit_step2 = times2(step_1_1_q);

  // load_q[d] is P' + d * F'
  reg [PW-1:0] load_base_q;
  wire [ALT_COUNT*PW-1:0] load_q = {sum_q[6*PW+:HCE_LANES*PW], load_base_q};

  always @(posedge clk) begin
    load_base_q <= rec_phase;
  end

  // ==========================================================================
  // Phase loop
  // ==========================================================================
  wire [HCE_LANES*PW-1:0] commit_steps = {
    commit_step3_q, commit_step2, commit_step1_q, times4(next_freq_q)
  };
  wire [PW-1:0] run_freq = commit ? next_freq_q : freq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q  <= {PW{1'b0}};
      freq3_q <= {PW{1'b0}};
    end else if (commit) begin
      freq_q  <= next_freq_q;
      freq3_q <= next_freq3_q;
    end
  end

  // Lane steps (j, k) in pair order
  wire [PAIR_COUNT*PW-1:0] pair_steps = {
    freq3_q,
    step_2_1_q,
    times2(freq_q),
    step_1_2_q,
    step_1_1_q,
    freq_q,
    next_freq3_q,
    times2(next_freq_q),
    next_freq_q,
    {PW{1'b0}}
  };

  wire [PAIR_COUNT*ANGLE_WIDTH-1:0] pair_s24;

  hce_tap_split_loop #(
      .WIDTH     (PW),
      .LOW       (LW),
      .PAIR_COUNT(PAIR_COUNT)
  ) u_loop (
      .clk              (clk),
      .rst_n            (rst_n),
      .commit_early     (commit_early),
      .commit_lane_early(commit_lane_early),
      .load_early       (commit_early & rec_load_phase),
      .run_step         (times4(run_freq)),
      .commit_steps     (commit_steps),
      .load_values      (load_q[PW+:HCE_LANES*PW]),
      .pair_steps       (pair_steps),
      .pair_sums_q      (pair_s24)
  );

  // ==========================================================================
  // Lane selects, registered at E(m + 24)
  // ==========================================================================
  reg [HCE_LANES*ANGLE_WIDTH-1:0] load_s23;
  reg [HCE_LANES-1:0] new_s23;
  reg [HCE_LANES-1:0] load_sel_s23;
  reg [HCE_LANE_BITS-1:0] first_s23;

  reg [HCE_LANES*ANGLE_WIDTH-1:0] load_s24;
  reg [HCE_LANES-1:0] new_s24;
  reg [HCE_LANES-1:0] load_sel_s24;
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

  genvar lane;
  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane_load
      localparam [HCE_LANE_BITS-1:0] LANE = lane;
      wire [HCE_LANE_BITS-1:0] distance = LANE - commit_lane;
      wire is_new = commit & ~sel_next[lane];
      wire [PW-1:0] load = load_q[distance*PW+:PW];
      wire unused_load_fraction = &{1'b0, load[FRAC_DROP-1:0]};

      always @(posedge clk) begin
        new_s23[lane]                           <= is_new;
        load_sel_s23[lane]                      <= is_new & rec_load_phase;
        load_s23[lane*ANGLE_WIDTH+:ANGLE_WIDTH] <= load[PW-1:FRAC_DROP];
      end
    end
  endgenerate

  always @(posedge clk) begin
    first_s23    <= commit ? commit_lane : {HCE_LANE_BITS{1'b0}};
    first_s24    <= first_s23;
    new_s24      <= new_s23;
    load_sel_s24 <= load_sel_s23;
    load_s24     <= load_s23;
  end

  // ==========================================================================
  // Lane phases, registered at E(m + 25)
  // ==========================================================================
  genvar j;
  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane
      wire [HCE_LANES*ANGLE_WIDTH-1:0] fresh;
      reg [ANGLE_WIDTH-1:0] phase;

      for (j = 0; j < HCE_LANES; j = j + 1) begin : g_first
        localparam PAIR = (j <= lane) ? pair_index(j, lane) : pair_index(lane, lane);
        assign fresh[j*ANGLE_WIDTH+:ANGLE_WIDTH] = pair_s24[PAIR*ANGLE_WIDTH+:ANGLE_WIDTH];
      end

      always @* begin
        if (load_sel_s24[lane]) begin
          phase = load_s24[lane*ANGLE_WIDTH+:ANGLE_WIDTH];
        end else if (new_s24[lane]) begin
          phase = fresh[first_s24*ANGLE_WIDTH+:ANGLE_WIDTH];
        end else begin
          phase = pair_s24[pair_index(lane, lane)*ANGLE_WIDTH+:ANGLE_WIDTH];
        end
      end

      always @(posedge clk) begin
        phase_s25[lane*ANGLE_WIDTH+:ANGLE_WIDTH] <= phase;
      end
    end
  endgenerate

endmodule
