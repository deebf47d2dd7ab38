// ============================================================================
// hce_tap_window.v  Block row and window offsets of one tap
// ============================================================================

module hce_tap_window #(
    parameter OUTPUTS = 1
) (
    clk,
    n_s5,
    mu_s5,
    first_s5,
    sel_s5,
    lead_s5,
    origin_s5,
    origin_low_s6,
    row_s6,
    sel_s10,
    offset_s11,
    mu_s11
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROW_SHIFT = 3;
  localparam ORIGIN_WIDTH = HCE_ROW_ADDR_WIDTH + ROW_SHIFT;
  localparam ELEMENTS = OUTPUTS * HCE_LANES;
  localparam OFFSET_EDGE = 7;
  localparam SEL_EDGE = 6;
  localparam MU_EDGE = 5;
  localparam OUT_EDGE = HCE_LAT_ROW + HCE_LAT_MEM;

  input wire clk;
  input wire [ELEMENTS*HCE_INT_WIDTH-1:0] n_s5;
  input wire [ELEMENTS*HCE_MU_WIDTH-1:0] mu_s5;
  input wire [HCE_LANE_BITS-1:0] first_s5;
  input wire [HCE_LANES-1:0] sel_s5;
  input wire [HCE_LANES-1:0] lead_s5;
  input wire [HCE_LANES*ORIGIN_WIDTH-1:0] origin_s5;
  input wire [HCE_LANES*HCE_OFFSET_SEL_WIDTH-1:0] origin_low_s6;
  output reg [HCE_ROW_ADDR_WIDTH-1:0] row_s6;
  output wire [HCE_LANES-1:0] sel_s10;
  output wire [ELEMENTS*HCE_OFFSET_SEL_WIDTH-1:0] offset_s11;
  output wire [ELEMENTS*HCE_MU_WIDTH-1:0] mu_s11;

  // ==========================================================================
  // Block row, registered at E(m + 6)
  // ==========================================================================
  // The oldest window of the block belongs to the first lane of the set in
  // effect at the end of the clock, in the output with the larger delay.
  // s - n never falls from one lane to the next, because the delay moves by
  // less than one sample per sample, so the lanes after it and the next clock
  // stay within the 64 samples.
  wire [ORIGIN_WIDTH-1:0] origin = origin_s5[first_s5*ORIGIN_WIDTH+:ORIGIN_WIDTH];
  wire [HCE_INT_WIDTH-1:0] first_n0 = n_s5[first_s5*HCE_INT_WIDTH+:HCE_INT_WIDTH];
  wire [ORIGIN_WIDTH-1:0] start0 = origin - {{ROW_SHIFT{1'b0}}, first_n0};
  wire [ORIGIN_WIDTH-1:0] start;

  // The lead output is the one with the larger offset, flagged a clock
  // earlier. Where the offsets differ but the integer delays do not, both
  // starts are equal, so the flag gives the same row as a compare of n.
  generate
    if (OUTPUTS == 2) begin : g_lead_array
      wire [HCE_INT_WIDTH-1:0] first_n1 =
          n_s5[HCE_LANES*HCE_INT_WIDTH+first_s5*HCE_INT_WIDTH+:HCE_INT_WIDTH];
      wire [ORIGIN_WIDTH-1:0] start1 = origin - {{ROW_SHIFT{1'b0}}, first_n1};
      assign start = lead_s5[first_s5] ? start1 : start0;
    end else begin : g_lead_duplex
      wire unused_lead = &{1'b0, lead_s5};
      assign start = start0;
    end
  endgenerate

  wire unused_start_low = &{1'b0, start[ROW_SHIFT-1:0]};

  reg  [                    ROW_SHIFT-1:0] row_prev_low_s6;
  reg  [                    HCE_LANES-1:0] sel_s6;
  reg  [ELEMENTS*HCE_OFFSET_SEL_WIDTH-1:0] n_low_s6;

  always @(posedge clk) begin
    row_s6          <= start[ORIGIN_WIDTH-1:ROW_SHIFT];
    row_prev_low_s6 <= row_s6[ROW_SHIFT-1:0];
    sel_s6          <= sel_s5;
  end

  // ==========================================================================
  // Window offsets, registered at E(m + 7)
  // ==========================================================================
  // Offsets are taken modulo 64, which is exact because every window lies in
  // its block.
  reg [ELEMENTS*HCE_OFFSET_SEL_WIDTH-1:0] offset_s7;

  genvar lane;
  genvar o;
  generate
    for (o = 0; o < OUTPUTS; o = o + 1) begin : g_output
      for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : g_lane
        localparam ELEMENT = o * HCE_LANES + lane;
        wire [ROW_SHIFT-1:0] block_low = sel_s6[lane] ? row_prev_low_s6 : row_s6[ROW_SHIFT-1:0];

        always @(posedge clk) begin
          n_low_s6[ELEMENT*HCE_OFFSET_SEL_WIDTH+:HCE_OFFSET_SEL_WIDTH] <=
              n_s5[ELEMENT*HCE_INT_WIDTH+:HCE_OFFSET_SEL_WIDTH];
          offset_s7[ELEMENT*HCE_OFFSET_SEL_WIDTH+:HCE_OFFSET_SEL_WIDTH] <=
              origin_low_s6[lane*HCE_OFFSET_SEL_WIDTH+:HCE_OFFSET_SEL_WIDTH]
              - n_low_s6[ELEMENT*HCE_OFFSET_SEL_WIDTH+:HCE_OFFSET_SEL_WIDTH]
              - {block_low, {ROW_SHIFT{1'b0}}};
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Alignment to E(m + 11)
  // ==========================================================================
  hce_tap_pipe #(
      .WIDTH (ELEMENTS * HCE_OFFSET_SEL_WIDTH),
      .STAGES(OUT_EDGE - OFFSET_EDGE)
  ) u_offset_pipe (
      .clk (clk),
      .din (offset_s7),
      .dout(offset_s11)
  );

  hce_tap_pipe #(
      .WIDTH (HCE_LANES),
      .STAGES(OUT_EDGE - SEL_EDGE - 1)
  ) u_sel_pipe (
      .clk (clk),
      .din (sel_s6),
      .dout(sel_s10)
  );

  hce_tap_pipe #(
      .WIDTH (ELEMENTS * HCE_MU_WIDTH),
      .STAGES(OUT_EDGE - MU_EDGE)
  ) u_mu_pipe (
      .clk (clk),
      .din (mu_s5),
      .dout(mu_s11)
  );

endmodule
