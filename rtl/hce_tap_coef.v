// ============================================================================
// hce_tap_coef.v  Coefficient path of one tap
// ============================================================================

module hce_tap_coef #(
    parameter OUTPUTS = 1
) (
    clk,
    rst_n,
    pend_fields,
    pend_mask,
    capture,
    write_sel,
    read_sel,
    late_apply_early,
    late_lane_early,
    coef_s31
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_record.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ELEMENTS = OUTPUTS * HCE_LANES;
  localparam GW = HCE_GAIN_WIDTH;
  localparam CW = HCE_COEF_WIDTH;
  localparam PO = HCE_POFFSET_WIDTH;

  // Captured record
  localparam LOAD_BASE = HCE_C_LD_PHASE;
  localparam LOAD_BITS = HCE_C_LD_OFFSET - LOAD_BASE + 1;
  localparam R_ENABLE = LOAD_BITS;
  localparam R_CORE = R_ENABLE + 1;
  localparam CORE_WIDTH = HCE_TF_RAMP_LSB + HCE_RAMP_WIDTH - HCE_TF_PHASE_LSB;
  localparam R_POFFSET = R_CORE + CORE_WIDTH;
  localparam POFFSET_WIDTH = OUTPUTS * PO;
  localparam RECORD_WIDTH = R_POFFSET + POFFSET_WIDTH;
  localparam R_PHASE = R_CORE;
  localparam R_FREQ = R_CORE + HCE_TF_FREQ_LSB - HCE_TF_PHASE_LSB;
  localparam R_GAIN_I = R_CORE + HCE_TF_GAIN_I_LSB - HCE_TF_PHASE_LSB;
  localparam R_GAIN_Q = R_CORE + HCE_TF_GAIN_Q_LSB - HCE_TF_PHASE_LSB;
  localparam R_STEP_I = R_CORE + HCE_TF_STEP_I_LSB - HCE_TF_PHASE_LSB;
  localparam R_STEP_Q = R_CORE + HCE_TF_STEP_Q_LSB - HCE_TF_PHASE_LSB;
  localparam R_RAMP = R_CORE + HCE_TF_RAMP_LSB - HCE_TF_PHASE_LSB;

  // Pipeline edges after the loops
  localparam SWITCH_EDGE = 24;
  localparam PHASE_EDGE = 25;
  localparam GAIN_EDGE = 25;
  localparam ROTATE_GAIN_EDGE = 26;
  localparam ENABLE_EDGE = 30;

  input wire clk;
  input wire rst_n;
  input wire [HCE_TF_WIDTH-1:0] pend_fields;
  input wire pend_mask;
  input wire capture;
  input wire write_sel;
  input wire read_sel;
  input wire late_apply_early;
  input wire [HCE_LANE_BITS-1:0] late_lane_early;
  output wire [ELEMENTS*2*CW-1:0] coef_s31;

  // ==========================================================================
  // Capture queue
  // ==========================================================================
  // Two entries, because the loops below run up to 30 clocks behind the
  // commit pulse and commits can be 16 clocks apart.
  wire [RECORD_WIDTH-1:0] record = {
    pend_fields[HCE_TF_POFFSET0_LSB+:POFFSET_WIDTH],
    pend_fields[HCE_TF_PHASE_LSB+:CORE_WIDTH],
    pend_fields[HCE_TF_ENABLE_LSB],
    pend_fields[HCE_TF_LOAD_LSB+LOAD_BASE+:LOAD_BITS]
  };

  wire unused_delay_fields = &{
    1'b0,
    pend_fields[HCE_TF_POFFSET0_LSB-1:HCE_TF_OFFSET0_LSB],
    pend_fields[HCE_TF_PHASE_LSB-1:HCE_TF_DELAY_LSB],
    pend_fields[HCE_TF_LOAD_LSB+HCE_C_LD_RATE:HCE_TF_LOAD_LSB]
  };

  generate
    if (OUTPUTS == 1) begin : g_duplex_fields
      wire unused_poffset1 = &{1'b0, pend_fields[HCE_TF_POFFSET1_LSB+:PO]};
    end
  endgenerate

  reg [RECORD_WIDTH-1:0] entry0_q;
  reg [RECORD_WIDTH-1:0] entry1_q;
  reg                    mask0_q;
  reg                    mask1_q;

  always @(posedge clk) begin
    if (capture & ~write_sel) begin
      entry0_q <= record;
    end
    if (capture & write_sel) begin
      entry1_q <= record;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask0_q <= 1'b0;
      mask1_q <= 1'b0;
    end else begin
      if (capture & ~write_sel) begin
        mask0_q <= pend_mask;
      end
      if (capture & write_sel) begin
        mask1_q <= pend_mask;
      end
    end
  end

  // The loops read local copies of the oldest entry and of the commit pulse,
  // which keeps the pointer and the lane off their paths. The copy settles
  // long before use, because an entry is captured at least 8 clocks ahead.
  reg [ RECORD_WIDTH-1:0] head_q;
  reg                     head_mask_q;
  reg                     late_apply_q;
  reg [HCE_LANE_BITS-1:0] late_lane_q;

  always @(posedge clk) begin
    head_q <= read_sel ? entry1_q : entry0_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_mask_q  <= 1'b0;
      late_apply_q <= 1'b0;
      late_lane_q  <= {HCE_LANE_BITS{1'b0}};
    end else begin
      head_mask_q  <= read_sel ? mask1_q : mask0_q;
      late_apply_q <= late_apply_early;
      late_lane_q  <= late_lane_early;
    end
  end

  wire commit = late_apply_q & head_mask_q;

  // The same commit a clock ahead, for the loops to choose their next step
  wire commit_early = late_apply_early & (read_sel ? mask1_q : mask0_q);

  wire rec_load_phase = head_q[HCE_C_LD_PHASE-LOAD_BASE];
  wire rec_load_freq = head_q[HCE_C_LD_FREQ-LOAD_BASE];
  wire rec_load_gain = head_q[HCE_C_LD_GAIN-LOAD_BASE];
  wire rec_load_enable = head_q[HCE_C_LD_ENABLE-LOAD_BASE];
  wire rec_load_offset = head_q[HCE_C_LD_OFFSET-LOAD_BASE];
  wire rec_enable = head_q[R_ENABLE];
  wire [POFFSET_WIDTH-1:0] rec_poffsets = head_q[R_POFFSET+:POFFSET_WIDTH];

  // ==========================================================================
  // Phase and gain loops
  // ==========================================================================
  wire [HCE_LANES*PO-1:0] phase_s25;
  wire [HCE_LANES*GW-1:0] gain_i_s25;
  wire [HCE_LANES*GW-1:0] gain_q_s25;

  hce_tap_nco u_nco (
      .clk              (clk),
      .rst_n            (rst_n),
      .rec_load_phase   (rec_load_phase),
      .rec_load_freq    (rec_load_freq),
      .rec_phase        (head_q[R_PHASE+:HCE_PHASE_WIDTH]),
      .rec_freq         (head_q[R_FREQ+:HCE_FREQ_WIDTH]),
      .commit           (commit),
      .commit_lane      (late_lane_q),
      .commit_early     (commit_early),
      .commit_lane_early(late_lane_early),
      .phase_s25        (phase_s25)
  );

  hce_tap_gain u_gain_i (
      .clk              (clk),
      .rst_n            (rst_n),
      .rec_load_gain    (rec_load_gain),
      .rec_target       (head_q[R_GAIN_I+:GW]),
      .rec_step         (head_q[R_STEP_I+:HCE_GAIN_ACC_WIDTH]),
      .rec_ramp         (head_q[R_RAMP+:HCE_RAMP_WIDTH]),
      .commit           (commit),
      .commit_lane      (late_lane_q),
      .commit_early     (commit_early),
      .commit_lane_early(late_lane_early),
      .gain_s25         (gain_i_s25)
  );

  hce_tap_gain u_gain_q (
      .clk              (clk),
      .rst_n            (rst_n),
      .rec_load_gain    (rec_load_gain),
      .rec_target       (head_q[R_GAIN_Q+:GW]),
      .rec_step         (head_q[R_STEP_Q+:HCE_GAIN_ACC_WIDTH]),
      .rec_ramp         (head_q[R_RAMP+:HCE_RAMP_WIDTH]),
      .commit           (commit),
      .commit_lane      (late_lane_q),
      .commit_early     (commit_early),
      .commit_lane_early(late_lane_early),
      .gain_s25         (gain_q_s25)
  );

  // ==========================================================================
  // Enable and phase offsets
  // ==========================================================================
  reg                      enable_q;
  reg  [POFFSET_WIDTH-1:0] poffset_q;
  reg                      old_enable_s23;
  reg  [POFFSET_WIDTH-1:0] old_poffset_s23;
  reg  [    HCE_LANES-1:0] sel_s23;
  reg  [    HCE_LANES-1:0] sel_next;
  reg  [    HCE_LANES-1:0] enable_s24;
  reg  [  ELEMENTS*PO-1:0] poffset_s24;

  wire                     poffset_commit = commit & rec_load_offset & (OUTPUTS == 2);

  always @* begin
    case (late_lane_q)
      2'd0:    sel_next = 4'b0000;
      2'd1:    sel_next = 4'b0001;
      2'd2:    sel_next = 4'b0011;
      default: sel_next = 4'b0111;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q  <= 1'b0;
      poffset_q <= {POFFSET_WIDTH{1'b0}};
    end else begin
      if (commit & rec_load_enable) begin
        enable_q <= rec_enable;
      end
      if (poffset_commit) begin
        poffset_q <= rec_poffsets;
      end
    end
  end

  always @(posedge clk) begin
    old_enable_s23  <= enable_q;
    old_poffset_s23 <= poffset_q;
    sel_s23         <= commit ? sel_next : {HCE_LANES{1'b0}};
  end

  genvar lane;
  genvar o;
  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane_switch
      always @(posedge clk) begin
        enable_s24[lane] <= sel_s23[lane] ? old_enable_s23 : enable_q;
      end
      for (o = 0; o < OUTPUTS; o = o + 1) begin : g_poffset
        always @(posedge clk) begin
          poffset_s24[(o*HCE_LANES+lane)*PO+:PO] <=
              sel_s23[lane] ? old_poffset_s23[o*PO+:PO] : poffset_q[o*PO+:PO];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Gain, phase offset and enable alignment
  // ==========================================================================
  wire [2*HCE_LANES*GW-1:0] gain_s26;
  wire [   ELEMENTS*PO-1:0] poffset_s25;
  wire [     HCE_LANES-1:0] enable_s30;

  hce_tap_pipe #(
      .WIDTH (2 * HCE_LANES * GW),
      .STAGES(ROTATE_GAIN_EDGE - GAIN_EDGE)
  ) u_gain_pipe (
      .clk (clk),
      .din ({gain_q_s25, gain_i_s25}),
      .dout(gain_s26)
  );

  hce_tap_pipe #(
      .WIDTH (ELEMENTS * PO),
      .STAGES(PHASE_EDGE - SWITCH_EDGE)
  ) u_poffset_pipe (
      .clk (clk),
      .din (poffset_s24),
      .dout(poffset_s25)
  );

  hce_tap_pipe #(
      .WIDTH (HCE_LANES),
      .STAGES(ENABLE_EDGE - SWITCH_EDGE)
  ) u_enable_pipe (
      .clk (clk),
      .din (enable_s24),
      .dout(enable_s30)
  );

  // ==========================================================================
  // Rotation per output and lane
  // ==========================================================================
  generate
    for (o = 0; o < OUTPUTS; o = o + 1) begin : g_output
      for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane
        localparam ELEMENT = o * HCE_LANES + lane;

        hce_tap_rotate u_rotate (
            .clk        (clk),
            .phase_s25  (phase_s25[lane*PO+:PO]),
            .poffset_s25(poffset_s25[ELEMENT*PO+:PO]),
            .gain_i_s26 (gain_s26[lane*GW+:GW]),
            .gain_q_s26 (gain_s26[(HCE_LANES+lane)*GW+:GW]),
            .enable_s30 (enable_s30[lane]),
            .coef_s31   (coef_s31[ELEMENT*2*CW+:2*CW])
        );
      end
    end
  endgenerate

endmodule
