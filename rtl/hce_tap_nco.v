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
    phase_s25
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PW = HCE_PHASE_WIDTH;
  localparam ANGLE_WIDTH = HCE_POFFSET_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire rec_load_phase;
  input wire rec_load_freq;
  input wire [PW-1:0] rec_phase;
  input wire [HCE_FREQ_WIDTH-1:0] rec_freq;
  input wire commit;
  input wire [HCE_LANE_BITS-1:0] commit_lane;
  output reg [HCE_LANES*ANGLE_WIDTH-1:0] phase_s25;

  // ==========================================================================
  // Tap state
  // ==========================================================================
  reg  [PW-1:0] phase_q;
  reg  [PW-1:0] freq_q;
  reg  [PW-1:0] freq3_q;

  // ==========================================================================
  // Precompute from the captured record
  // ==========================================================================
  reg  [PW-1:0] next_freq_q;
  reg  [PW-1:0] next_freq3_q;
  reg  [PW-1:0] commit_step1_q;
  reg  [PW-1:0] commit_step2_q;
  reg  [PW-1:0] commit_step3_q;

  wire [PW-1:0] rec_freq3 = rec_freq + {rec_freq[PW-2:0], 1'b0};

  always @(posedge clk) begin
    next_freq_q  <= rec_load_freq ? rec_freq : freq_q;
    next_freq3_q <= rec_load_freq ? rec_freq3 : freq3_q;
  end

  // Advance over a commit clock, j * F + (4 - j) * F', or (4 - j) * F' alone
  always @(posedge clk) begin
    commit_step1_q <= rec_load_phase ? next_freq3_q : freq_q + next_freq3_q;
    commit_step2_q <= rec_load_phase ? {next_freq_q[PW-2:0], 1'b0} :
                                       {freq_q[PW-2:0] + next_freq_q[PW-2:0], 1'b0};
    commit_step3_q <= rec_load_phase ? next_freq_q : freq3_q + next_freq_q;
  end

  // ==========================================================================
  // Phase loop
  // ==========================================================================
  reg [PW-1:0] lead_step;
  reg [PW-1:0] commit_step;

  always @* begin
    case (commit_lane)
      2'd0: begin
        lead_step   = {PW{1'b0}};
        commit_step = {next_freq_q[PW-3:0], 2'b00};
      end
      2'd1: begin
        lead_step   = freq_q;
        commit_step = commit_step1_q;
      end
      2'd2: begin
        lead_step   = {freq_q[PW-2:0], 1'b0};
        commit_step = commit_step2_q;
      end
      default: begin
        lead_step   = freq3_q;
        commit_step = commit_step3_q;
      end
    endcase
  end

  wire [PW-1:0] loop_base = (commit & rec_load_phase) ? rec_phase : phase_q;
  wire [PW-1:0] loop_step = commit ? commit_step : {freq_q[PW-3:0], 2'b00};
  wire [PW-1:0] phase_next = loop_base + loop_step;
  wire [PW-1:0] new_phase = ~commit ? phase_q : (rec_load_phase ? rec_phase : phase_q + lead_step);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= {PW{1'b0}};
      freq_q  <= {PW{1'b0}};
      freq3_q <= {PW{1'b0}};
    end else begin
      phase_q <= phase_next;
      if (commit) begin
        freq_q  <= next_freq_q;
        freq3_q <= next_freq3_q;
      end
    end
  end

  // ==========================================================================
  // Lane bases, registered at E(m + 24)
  // ==========================================================================
  reg [           PW-1:0] old_phase_s24;
  reg [           PW-1:0] new_phase_s24;
  reg [           PW-1:0] old_freq_s24;
  reg [           PW-1:0] old_freq3_s24;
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
    old_phase_s24 <= phase_q;
    new_phase_s24 <= new_phase;
    old_freq_s24  <= freq_q;
    old_freq3_s24 <= freq3_q;
    first_s24     <= commit ? commit_lane : {HCE_LANE_BITS{1'b0}};
    sel_s24       <= commit ? sel_next : {HCE_LANES{1'b0}};
  end

  // ==========================================================================
  // Lane phases, registered at E(m + 25)
  // ==========================================================================
  wire [HCE_LANES*(PW-ANGLE_WIDTH)-1:0] lane_fraction;

  genvar lane;
  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane
      localparam [HCE_LANE_BITS-1:0] LANE = lane;

      // The state registers already hold the new frequency
      wire use_old = sel_s24[lane];
      wire [HCE_LANE_BITS-1:0] multiple = use_old ? LANE : LANE - first_s24;
      wire [PW-1:0] base = use_old ? old_phase_s24 : new_phase_s24;
      wire [PW-1:0] freq = use_old ? old_freq_s24 : freq_q;
      wire [PW-1:0] freq3 = use_old ? old_freq3_s24 : freq3_q;
      reg [PW-1:0] step;
      wire [PW-1:0] phase = base + step;

      always @* begin
        case (multiple)
          2'd0:    step = {PW{1'b0}};
          2'd1:    step = freq;
          2'd2:    step = {freq[PW-2:0], 1'b0};
          default: step = freq3;
        endcase
      end

      assign lane_fraction[lane*(PW-ANGLE_WIDTH)+:PW-ANGLE_WIDTH] = phase[PW-ANGLE_WIDTH-1:0];

      always @(posedge clk) begin
        phase_s25[lane*ANGLE_WIDTH+:ANGLE_WIDTH] <= phase[PW-1-:ANGLE_WIDTH];
      end
    end
  endgenerate

  // Only the top bits reach the angle, the sum still runs full width
  wire unused_lane_fraction = &{1'b0, lane_fraction};

endmodule
