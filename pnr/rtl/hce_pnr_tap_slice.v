// ============================================================================
// hce_pnr_tap_slice.v  One tap of the tap controller, for layout
// ============================================================================

// The output clock, window origin and commit delay line that the taps share
// are inputs here. OUTPUTS is 1 for the Duplex build and 2 for the Array
// build.
module hce_pnr_tap_slice #(
    parameter OUTPUTS = 1
) (
    clk,
    rst_n,
    pend_fields,
    pend_mask,
    pend_valid,
    apply,
    apply_lane,
    origin_s5,
    origin_low_s6,
    write_sel,
    read_sel,
    late_apply_early,
    late_lane_early,
    row_s6,
    sel_s10,
    offset_s11,
    mu_s11,
    coef_s31,
    clamp_s5
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_record.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ORIGIN_WIDTH = HCE_ROW_ADDR_WIDTH + 3;
  localparam CW = HCE_COEF_WIDTH;
  localparam ELEMENTS = OUTPUTS * HCE_LANES;

  input wire clk;
  input wire rst_n;
  input wire [HCE_TF_WIDTH-1:0] pend_fields;
  input wire pend_mask;
  input wire pend_valid;
  input wire apply;
  input wire [HCE_LANE_BITS-1:0] apply_lane;
  input wire [HCE_LANES*ORIGIN_WIDTH-1:0] origin_s5;
  input wire [HCE_LANES*HCE_OFFSET_SEL_WIDTH-1:0] origin_low_s6;
  input wire write_sel;
  input wire read_sel;
  input wire late_apply_early;
  input wire [HCE_LANE_BITS-1:0] late_lane_early;
  output wire [HCE_ROW_ADDR_WIDTH-1:0] row_s6;
  output wire [HCE_LANES-1:0] sel_s10;
  output wire [ELEMENTS*HCE_OFFSET_SEL_WIDTH-1:0] offset_s11;
  output wire [ELEMENTS*HCE_MU_WIDTH-1:0] mu_s11;
  output wire [ELEMENTS*2*CW-1:0] coef_s31;
  output wire clamp_s5;

  wire [ELEMENTS*HCE_INT_WIDTH-1:0] n_s5;
  wire [ELEMENTS*HCE_MU_WIDTH-1:0] mu_s5;
  wire [HCE_LANE_BITS-1:0] first_s5;
  wire [HCE_LANES-1:0] sel_s5;
  wire [HCE_LANES-1:0] lead_s5;

  hce_tap_accum #(
      .OUTPUTS(OUTPUTS)
  ) u_accum (
      .clk             (clk),
      .rst_n           (rst_n),
      .pend_valid      (pend_valid),
      .pend_load_delay (pend_fields[HCE_TF_LOAD_LSB+HCE_C_LD_DELAY]),
      .pend_load_rate  (pend_fields[HCE_TF_LOAD_LSB+HCE_C_LD_RATE]),
      .pend_load_offset(pend_fields[HCE_TF_LOAD_LSB+HCE_C_LD_OFFSET]),
      .pend_delay      (pend_fields[HCE_TF_DELAY_LSB+:HCE_DELAY_WIDTH]),
      .pend_rate       (pend_fields[HCE_TF_RATE_LSB+:HCE_RATE_WIDTH]),
      .pend_offsets    (pend_fields[HCE_TF_OFFSET0_LSB+:2*HCE_OFFSET_WIDTH]),
      .commit          (apply & pend_mask),
      .commit_lane     (apply_lane),
      .n_s5            (n_s5),
      .mu_s5           (mu_s5),
      .first_s5        (first_s5),
      .sel_s5          (sel_s5),
      .lead_s5         (lead_s5),
      .clamp_s5        (clamp_s5)
  );

  hce_tap_window #(
      .OUTPUTS(OUTPUTS)
  ) u_window (
      .clk          (clk),
      .n_s5         (n_s5),
      .mu_s5        (mu_s5),
      .first_s5     (first_s5),
      .sel_s5       (sel_s5),
      .lead_s5      (lead_s5),
      .origin_s5    (origin_s5),
      .origin_low_s6(origin_low_s6),
      .row_s6       (row_s6),
      .sel_s10      (sel_s10),
      .offset_s11   (offset_s11),
      .mu_s11       (mu_s11)
  );

  hce_tap_coef #(
      .OUTPUTS(OUTPUTS)
  ) u_coef (
      .clk             (clk),
      .rst_n           (rst_n),
      .pend_fields     (pend_fields),
      .pend_mask       (pend_mask),
      .capture         (apply),
      .write_sel       (write_sel),
      .read_sel        (read_sel),
      .late_apply_early(late_apply_early),
      .late_lane_early (late_lane_early),
      .coef_s31        (coef_s31)
  );

endmodule
