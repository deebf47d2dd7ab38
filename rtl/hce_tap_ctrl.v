// ============================================================================
// hce_tap_ctrl.v  Tap controller: delays, windows and coefficients
// ============================================================================

module hce_tap_ctrl #(
    parameter OUTPUTS = 1
) (
    clk,
    rst_n,
    seq_pend_fields,
    seq_pend_mask,
    seq_pend_valid,
    seq_apply,
    seq_apply_lane,
    tc_row,
    tc_sel,
    tc_offset,
    tc_mu,
    tc_coef,
    tc_clamp_ev
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_record.vh"
  /* verilator lint_on UNUSEDPARAM */

  // HCE_TAP_WINDOW lets a unit testbench choose the window length itself
`ifdef HCE_TAP_WINDOW
  localparam FARROW_TAPS = `HCE_TAP_WINDOW;
`else
  /* verilator lint_off UNUSEDPARAM */
  `include "hce_farrow_coef.vh"
  /* verilator lint_on UNUSEDPARAM */
`endif

  localparam ELEMENTS = OUTPUTS * HCE_TAPS * HCE_LANES;
  localparam TAP_ELEMENTS = OUTPUTS * HCE_LANES;
  localparam CW = HCE_COEF_WIDTH;

  // Sample index modulo 2^17, enough for a row index modulo 2^14
  localparam ROW_SHIFT = 3;
  localparam ORIGIN_WIDTH = HCE_ROW_ADDR_WIDTH + ROW_SHIFT;
  localparam CLOCK_WIDTH = ORIGIN_WIDTH - HCE_LANE_BITS;
  localparam ORIGIN_EDGE = 5;
  localparam [CLOCK_WIDTH-1:0] CLOCK_START = (1 << CLOCK_WIDTH) - ORIGIN_EDGE;
  localparam integer WINDOW_HALF = FARROW_TAPS / 2;
  localparam [ORIGIN_WIDTH-1:0] WINDOW_BACK = WINDOW_HALF[ORIGIN_WIDTH-1:0];

  // The phase and gain loops run behind the delay loop, as late as the
  // loop halves and rotation stages allow, instead of delaying 48
  // coefficients.
  localparam LOOP_EDGE = HCE_LAT_APPLY + 1;
  localparam COEF_EDGE = HCE_LAT_ROW + HCE_LAT_MEM + HCE_LAT_FARROW;
  localparam ROTATE_STAGES = 8;
  localparam LATE_STAGES = COEF_EDGE - ROTATE_STAGES - LOOP_EDGE;

  // The late loops need their record copied and precomputed before the
  // delayed commit, and the two-entry queue must drain before a third commit.
  localparam LATE_MIN = 8;
  localparam LATE_MAX = 2 * HCE_COMMIT_LEAD / HCE_LANES - 2;

  input wire clk;
  input wire rst_n;
  input wire [HCE_TAPS*HCE_TF_WIDTH-1:0] seq_pend_fields;
  input wire [HCE_TAPS-1:0] seq_pend_mask;
  input wire seq_pend_valid;
  input wire seq_apply;
  input wire [HCE_LANE_BITS-1:0] seq_apply_lane;
  output wire [HCE_TAPS*HCE_ROW_ADDR_WIDTH-1:0] tc_row;
  output wire [HCE_TAPS*HCE_LANES-1:0] tc_sel;
  output wire [ELEMENTS*HCE_OFFSET_SEL_WIDTH-1:0] tc_offset;
  output wire [ELEMENTS*HCE_MU_WIDTH-1:0] tc_mu;
  output wire [ELEMENTS*2*CW-1:0] tc_coef;
  output wire [HCE_TAPS-1:0] tc_clamp_ev;

  // ==========================================================================
  // Budget check
  // ==========================================================================
  // A Farrow or row budget that leaves the late loops too few or too many
  // clocks must fail elaboration rather than misalign the coefficients.
  generate
    if (LATE_STAGES < LATE_MIN || LATE_STAGES > LATE_MAX) begin : gen_budget_mismatch
      hce_tap_ctrl_latency_mismatch u_latency_mismatch ();
    end
  endgenerate

  // ==========================================================================
  // Output clock and window origin
  // ==========================================================================
  // tc_clock_q holds m in the clock that registers E(m + 5)
  reg [CLOCK_WIDTH-1:0] tc_clock_q;
  reg [HCE_LANES*ORIGIN_WIDTH-1:0] tc_origin_s5;
  reg [HCE_LANES*HCE_OFFSET_SEL_WIDTH-1:0] tc_origin_low_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_clock_q <= CLOCK_START;
    end else begin
      tc_clock_q <= tc_clock_q + 1'b1;
    end
  end

  // Oldest window sample at zero delay, 4m + k - W/2
  wire [ORIGIN_WIDTH-1:0] tc_origin = {tc_clock_q, {HCE_LANE_BITS{1'b0}}} - WINDOW_BACK;

  genvar lane;
  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_origin
      localparam [ORIGIN_WIDTH-1:0] LANE = lane;
      always @(posedge clk) begin
        tc_origin_s5[lane*ORIGIN_WIDTH+:ORIGIN_WIDTH] <= tc_origin + LANE;
        tc_origin_low_s6[lane*HCE_OFFSET_SEL_WIDTH+:HCE_OFFSET_SEL_WIDTH] <=
            tc_origin_s5[lane*ORIGIN_WIDTH+:HCE_OFFSET_SEL_WIDTH];
      end
    end
  endgenerate

  // ==========================================================================
  // Commit delay line and capture pointers
  // ==========================================================================
  reg [LATE_STAGES-1:0] tc_late_apply_q;
  reg [(LATE_STAGES-1)*HCE_LANE_BITS-1:0] tc_late_lane_q;
  reg tc_write_sel_q;
  reg tc_read_sel_q;

  // Each tap registers the last stage itself
  wire tc_late_apply = tc_late_apply_q[LATE_STAGES-1];
  wire tc_late_apply_early = tc_late_apply_q[LATE_STAGES-2];
  wire [HCE_LANE_BITS-1:0] tc_late_lane_early =
      tc_late_lane_q[(LATE_STAGES-1)*HCE_LANE_BITS-1-:HCE_LANE_BITS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_late_apply_q <= {LATE_STAGES{1'b0}};
      tc_late_lane_q  <= {(LATE_STAGES - 1) * HCE_LANE_BITS{1'b0}};
      tc_write_sel_q  <= 1'b0;
      tc_read_sel_q   <= 1'b0;
    end else begin
      tc_late_apply_q <= {tc_late_apply_q[LATE_STAGES-2:0], seq_apply};
      tc_late_lane_q  <= {tc_late_lane_q[(LATE_STAGES-2)*HCE_LANE_BITS-1:0], seq_apply_lane};
      if (seq_apply) begin
        tc_write_sel_q <= ~tc_write_sel_q;
      end
      if (tc_late_apply) begin
        tc_read_sel_q <= ~tc_read_sel_q;
      end
    end
  end

  // ==========================================================================
  // Taps
  // ==========================================================================
  wire [ELEMENTS*HCE_INT_WIDTH-1:0] tc_n_s5;
  wire [HCE_TAPS*HCE_LANES-1:0] tc_lead_s5;

  genvar tap;
  genvar o;
  generate
    for (tap = 0; tap < HCE_TAPS; tap = tap + 1) begin : g_tap
      wire [HCE_TF_WIDTH-1:0] fields = seq_pend_fields[tap*HCE_TF_WIDTH+:HCE_TF_WIDTH];
      wire commit = seq_apply & seq_pend_mask[tap];
      wire [TAP_ELEMENTS*HCE_INT_WIDTH-1:0] accum_n_s5;
      wire [TAP_ELEMENTS*HCE_INT_WIDTH-1:0] window_n_s5;
      wire [TAP_ELEMENTS*HCE_MU_WIDTH-1:0] mu_s5;
      wire [HCE_LANE_BITS-1:0] first_s5;
      wire [HCE_LANES-1:0] sel_s5;
      wire [TAP_ELEMENTS*HCE_OFFSET_SEL_WIDTH-1:0] offset_s11;
      wire [TAP_ELEMENTS*HCE_MU_WIDTH-1:0] mu_s11;
      wire [TAP_ELEMENTS*2*CW-1:0] coef_s31;

      hce_tap_accum #(
          .OUTPUTS(OUTPUTS)
      ) u_accum (
          .clk             (clk),
          .rst_n           (rst_n),
          .pend_valid      (seq_pend_valid),
          .pend_load_delay (fields[HCE_TF_LOAD_LSB+HCE_C_LD_DELAY]),
          .pend_load_rate  (fields[HCE_TF_LOAD_LSB+HCE_C_LD_RATE]),
          .pend_load_offset(fields[HCE_TF_LOAD_LSB+HCE_C_LD_OFFSET]),
          .pend_delay      (fields[HCE_TF_DELAY_LSB+:HCE_DELAY_WIDTH]),
          .pend_rate       (fields[HCE_TF_RATE_LSB+:HCE_RATE_WIDTH]),
          .pend_offsets    (fields[HCE_TF_OFFSET0_LSB+:2*HCE_OFFSET_WIDTH]),
          .commit          (commit),
          .commit_lane     (seq_apply_lane),
          .n_s5            (accum_n_s5),
          .mu_s5           (mu_s5),
          .first_s5        (first_s5),
          .sel_s5          (sel_s5),
          .lead_s5         (tc_lead_s5[tap*HCE_LANES+:HCE_LANES]),
          .clamp_s5        (tc_clamp_ev[tap])
      );

      hce_tap_window #(
          .OUTPUTS(OUTPUTS)
      ) u_window (
          .clk          (clk),
          .n_s5         (window_n_s5),
          .mu_s5        (mu_s5),
          .first_s5     (first_s5),
          .sel_s5       (sel_s5),
          .lead_s5      (tc_lead_s5[tap*HCE_LANES+:HCE_LANES]),
          .origin_s5    (tc_origin_s5),
          .origin_low_s6(tc_origin_low_s6),
          .row_s6       (tc_row[tap*HCE_ROW_ADDR_WIDTH+:HCE_ROW_ADDR_WIDTH]),
          .sel_s10      (tc_sel[tap*HCE_LANES+:HCE_LANES]),
          .offset_s11   (offset_s11),
          .mu_s11       (mu_s11)
      );

      hce_tap_coef #(
          .OUTPUTS(OUTPUTS)
      ) u_coef (
          .clk             (clk),
          .rst_n           (rst_n),
          .pend_fields     (fields),
          .pend_mask       (seq_pend_mask[tap]),
          .capture         (seq_apply),
          .write_sel       (tc_write_sel_q),
          .read_sel        (tc_read_sel_q),
          .late_apply_early(tc_late_apply_early),
          .late_lane_early (tc_late_lane_early),
          .coef_s31        (coef_s31)
      );

      // Output-major buses
      for (o = 0; o < OUTPUTS; o = o + 1) begin : g_output
        localparam LOCAL = o * HCE_LANES;
        localparam GLOBAL = (o * HCE_TAPS + tap) * HCE_LANES;

        assign tc_n_s5[GLOBAL*HCE_INT_WIDTH+:HCE_LANES*HCE_INT_WIDTH] =
            accum_n_s5[LOCAL*HCE_INT_WIDTH+:HCE_LANES*HCE_INT_WIDTH];
        assign window_n_s5[LOCAL*HCE_INT_WIDTH+:HCE_LANES*HCE_INT_WIDTH] =
            tc_n_s5[GLOBAL*HCE_INT_WIDTH+:HCE_LANES*HCE_INT_WIDTH];
        assign tc_offset[GLOBAL*HCE_OFFSET_SEL_WIDTH+:HCE_LANES*HCE_OFFSET_SEL_WIDTH] =
            offset_s11[LOCAL*HCE_OFFSET_SEL_WIDTH+:HCE_LANES*HCE_OFFSET_SEL_WIDTH];
        assign tc_mu[GLOBAL*HCE_MU_WIDTH+:HCE_LANES*HCE_MU_WIDTH] =
            mu_s11[LOCAL*HCE_MU_WIDTH+:HCE_LANES*HCE_MU_WIDTH];
        assign tc_coef[GLOBAL*2*CW+:HCE_LANES*2*CW] = coef_s31[LOCAL*2*CW+:HCE_LANES*2*CW];
      end
    end
  endgenerate

endmodule
