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
  localparam HW = ANGLE_WIDTH;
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
  // The phase is held as two halves, and the high half runs a clock behind
  // the low half with its carry, so the loop never holds a 32-bit carry
  // chain. phase_low_q holds P of the clock that phase_high_q reaches a clock
  // later.
  reg [LW-1:0] phase_low_q;
  reg [HW-1:0] phase_high_q;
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
  // The step and the load of the next clock are chosen a clock ahead from the
  // early copy of the commit, so the loop holds one sum and one choice.
  wire [HCE_LANES*PW-1:0] commit_steps = {
    commit_step3_q, commit_step2, commit_step1_q, times4(next_freq_q)
  };
  wire [PW-1:0] run_freq = commit ? next_freq_q : freq_q;

  reg [PW-1:0] loop_step_q;
  reg loop_load_q;
  reg [PW-1:0] loop_value_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_step_q <= {PW{1'b0}};
      loop_load_q <= 1'b0;
    end else begin
      loop_step_q <= commit_early ? commit_steps[commit_lane_early*PW+:PW] : times4(run_freq);
      loop_load_q <= commit_early & rec_load_phase;
    end
  end

  // Entry of the lanes left after the commit lane, every lane after lane 0
  always @(posedge clk) begin
    case (commit_lane_early)
      2'd0:    loop_value_q <= load_q[HCE_LANES*PW+:PW];
      2'd1:    loop_value_q <= load_q[(HCE_LANES-1)*PW+:PW];
      2'd2:    loop_value_q <= load_q[(HCE_LANES-2)*PW+:PW];
      default: loop_value_q <= load_q[(HCE_LANES-3)*PW+:PW];
    endcase
  end

  wire [LW:0] low_sum = {1'b0, phase_low_q} + {1'b0, loop_step_q[LW-1:0]};
  wire [LW-1:0] low_next = loop_load_q ? loop_value_q[LW-1:0] : low_sum[LW-1:0];

  reg [HW-1:0] high_step_q;
  reg high_load_q;
  reg high_carry_q;
  reg [HW-1:0] high_value_q;

  wire [HW-1:0] high_next = high_load_q ? high_value_q :
      phase_high_q + high_step_q + {{(HW - 1) {1'b0}}, high_carry_q};

  always @(posedge clk) begin
    high_value_q <= loop_value_q[PW-1:LW];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_low_q  <= {LW{1'b0}};
      phase_high_q <= {HW{1'b0}};
      high_step_q  <= {HW{1'b0}};
      high_load_q  <= 1'b0;
      high_carry_q <= 1'b0;
      freq_q       <= {PW{1'b0}};
      freq3_q      <= {PW{1'b0}};
    end else begin
      phase_low_q  <= low_next;
      phase_high_q <= high_next;
      high_step_q  <= loop_step_q[PW-1:LW];
      high_load_q  <= loop_load_q;
      high_carry_q <= low_sum[LW];
      if (commit) begin
        freq_q  <= next_freq_q;
        freq3_q <= next_freq3_q;
      end
    end
  end

  // ==========================================================================
  // Lane sums, registered at E(m + 24)
  // ==========================================================================
  // Each lane sum follows the loop, with the carry of its low half and the
  // high half of its step registered first. Only the high half is kept.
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

  reg [PAIR_COUNT-1:0] pair_carry_s23;
  reg [PAIR_COUNT*HW-1:0] pair_step_s23;
  reg [HCE_LANES*ANGLE_WIDTH-1:0] load_s23;
  reg [HCE_LANES-1:0] new_s23;
  reg [HCE_LANES-1:0] load_sel_s23;
  reg [HCE_LANE_BITS-1:0] first_s23;

  reg [PAIR_COUNT*ANGLE_WIDTH-1:0] pair_s24;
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

  genvar pair;
  generate
    for (pair = 0; pair < PAIR_COUNT; pair = pair + 1) begin : g_pair
      wire [PW-1:0] step = pair_steps[pair*PW+:PW];
      wire [LW:0] low = {1'b0, phase_low_q} + {1'b0, step[LW-1:0]};
      wire unused_low = &{1'b0, low[LW-1:0]};
      wire [HW-1:0] high_carry = {{(HW - 1) {1'b0}}, pair_carry_s23[pair]};

      always @(posedge clk) begin
        pair_carry_s23[pair] <= low[LW];
        pair_step_s23[pair*HW+:HW] <= step[PW-1:LW];
        pair_s24[pair*HW+:HW] <= phase_high_q + pair_step_s23[pair*HW+:HW] + high_carry;
      end
    end
  endgenerate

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
