// ============================================================================
// hce_combiner.v  Tap combiner, attenuation and DAC format
// ============================================================================

module hce_combiner (
    clk,
    rst_n,
    fb_y,
    tc_coef,
    noise_i,
    noise_q,
    regs_att,
    regs_format,
    regs_sat_clear,
    dac_i,
    dac_q,
    comb_sat_ev,
    comb_sat_i,
    comb_sat_q
);

  `include "hce_params.vh"

  localparam ELEMENTS = HCE_TAPS * HCE_LANES;
  localparam SUM_WIDTH = HCE_COEF_WIDTH + HCE_INTERP_WIDTH + 4;
  localparam TAP_FIELDS = 2 * SUM_WIDTH;
  localparam NOISE_ROUND_WIDTH = HCE_NOISE_WIDTH + 1;
  localparam VALUE_WIDTH = SUM_WIDTH + HCE_ATT_WIDTH + 1 - HCE_OUT_SHIFT;
  localparam WAKE_WIDTH = $clog2(HCE_LATENCY + 1);

  // nu * 2^21 + 2^28 equals (nu + 2^7) * 2^21
  localparam [NOISE_ROUND_WIDTH-1:0] NOISE_ROUND = 1 << (HCE_OUT_SHIFT - 1 - HCE_NOISE_ALIGN);
  localparam signed [HCE_DAC_WIDTH-1:0] DAC_MAX = {1'b0, {(HCE_DAC_WIDTH - 1) {1'b1}}};
  localparam signed [HCE_DAC_WIDTH-1:0] DAC_MIN = {1'b1, {(HCE_DAC_WIDTH - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [ELEMENTS*2*HCE_INTERP_WIDTH-1:0] fb_y;
  input wire [ELEMENTS*2*HCE_COEF_WIDTH-1:0] tc_coef;
  input wire [HCE_LANES*HCE_NOISE_WIDTH-1:0] noise_i;
  input wire [HCE_LANES*HCE_NOISE_WIDTH-1:0] noise_q;
  input wire [HCE_ATT_WIDTH-1:0] regs_att;
  input wire regs_format;
  input wire regs_sat_clear;
  output reg [HCE_DAC_BUS_WIDTH-1:0] dac_i;
  output reg [HCE_DAC_BUS_WIDTH-1:0] dac_q;
  output reg comb_sat_ev;
  output reg [HCE_SAT_COUNT_WIDTH-1:0] comb_sat_i;
  output reg [HCE_SAT_COUNT_WIDTH-1:0] comb_sat_q;

  // ---------------------------------------------------------------------------
  // Stages 1 to 3: tap products
  // ---------------------------------------------------------------------------
  // Fields are regrouped lane-major here so that each tree takes one slice.
  wire [ELEMENTS*TAP_FIELDS-1:0] pairs_i_s3;
  wire [ELEMENTS*TAP_FIELDS-1:0] pairs_q_s3;

  genvar t;
  genvar k;
  generate
    for (t = 0; t < HCE_TAPS; t = t + 1) begin : g_tap
      for (k = 0; k < HCE_LANES; k = k + 1) begin : g_lane
        localparam SOURCE = t * HCE_LANES + k;
        localparam TARGET = k * HCE_TAPS + t;

        hce_comb_cmul u_cmul (
            .clk   (clk),
            .coef  (tc_coef[SOURCE*2*HCE_COEF_WIDTH+:2*HCE_COEF_WIDTH]),
            .sample(fb_y[SOURCE*2*HCE_INTERP_WIDTH+:2*HCE_INTERP_WIDTH]),
            .pair_i(pairs_i_s3[TARGET*TAP_FIELDS+:TAP_FIELDS]),
            .pair_q(pairs_q_s3[TARGET*TAP_FIELDS+:TAP_FIELDS])
        );
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Noise with the rounding constant
  // ---------------------------------------------------------------------------
  reg [HCE_LANES*NOISE_ROUND_WIDTH-1:0] noise_round_i_s7;
  reg [HCE_LANES*NOISE_ROUND_WIDTH-1:0] noise_round_q_s7;

  generate
    for (k = 0; k < HCE_LANES; k = k + 1) begin : g_noise
      wire [HCE_NOISE_WIDTH-1:0] lane_i = noise_i[k*HCE_NOISE_WIDTH+:HCE_NOISE_WIDTH];
      wire [HCE_NOISE_WIDTH-1:0] lane_q = noise_q[k*HCE_NOISE_WIDTH+:HCE_NOISE_WIDTH];

      always @(posedge clk) begin
        noise_round_i_s7[k*NOISE_ROUND_WIDTH+:NOISE_ROUND_WIDTH] <=
            {lane_i[HCE_NOISE_WIDTH-1], lane_i} + NOISE_ROUND;
        noise_round_q_s7[k*NOISE_ROUND_WIDTH+:NOISE_ROUND_WIDTH] <=
            {lane_q[HCE_NOISE_WIDTH-1], lane_q} + NOISE_ROUND;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Output settings
  // ---------------------------------------------------------------------------
  // ATTEN and OUT_CTRL are sampled once, beside stage 6, and travel with the
  // word. This makes a write take effect at exactly one DAC word. Each scale
  // unit samples its own copy of ATT.
  reg format_s6;
  reg format_s7;
  reg format_s8;
  reg format_s9;
  reg format_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_s6  <= 1'b0;
      format_s7  <= 1'b0;
      format_s8  <= 1'b0;
      format_s9  <= 1'b0;
      format_s10 <= 1'b0;
    end else begin
      format_s6  <= regs_format;
      format_s7  <= format_s6;
      format_s8  <= format_s7;
      format_s9  <= format_s8;
      format_s10 <= format_s9;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 4 to 10: sum, scale and round per lane
  // ---------------------------------------------------------------------------
  wire [HCE_LANES*VALUE_WIDTH-1:0] value_i_s10;
  wire [HCE_LANES*VALUE_WIDTH-1:0] value_q_s10;

  generate
    for (k = 0; k < HCE_LANES; k = k + 1) begin : g_sum
      wire signed [SUM_WIDTH-1:0] sum_i_s6;
      wire signed [SUM_WIDTH-1:0] sum_q_s6;

      hce_comb_tree u_tree_i (
          .clk  (clk),
          .pairs(pairs_i_s3[k*HCE_TAPS*TAP_FIELDS+:HCE_TAPS*TAP_FIELDS]),
          .sum  (sum_i_s6)
      );

      hce_comb_tree u_tree_q (
          .clk  (clk),
          .pairs(pairs_q_s3[k*HCE_TAPS*TAP_FIELDS+:HCE_TAPS*TAP_FIELDS]),
          .sum  (sum_q_s6)
      );

      hce_comb_scale u_scale_i (
          .clk        (clk),
          .rst_n      (rst_n),
          .sum        (sum_i_s6),
          .att        (regs_att),
          .noise_round(noise_round_i_s7[k*NOISE_ROUND_WIDTH+:NOISE_ROUND_WIDTH]),
          .value      (value_i_s10[k*VALUE_WIDTH+:VALUE_WIDTH])
      );

      hce_comb_scale u_scale_q (
          .clk        (clk),
          .rst_n      (rst_n),
          .sum        (sum_q_s6),
          .att        (regs_att),
          .noise_round(noise_round_q_s7[k*NOISE_ROUND_WIDTH+:NOISE_ROUND_WIDTH]),
          .value      (value_q_s10[k*VALUE_WIDTH+:VALUE_WIDTH])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Wake counter
  // ---------------------------------------------------------------------------
  // The count equals x just before edge E(x) and stops at HCE_LATENCY, so the
  // first real word is loaded at E(HCE_LATENCY). Until then the pipeline may
  // hold unknown values, which never reach the outputs or the counters.
  reg [WAKE_WIDTH-1:0] wake_count;
  wire live = (wake_count == HCE_LATENCY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_count <= {WAKE_WIDTH{1'b0}};
    end else if (!live) begin
      wake_count <= wake_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 11: saturation and format
  // ---------------------------------------------------------------------------
  wire [HCE_DAC_BUS_WIDTH-1:0] code_i;
  wire [HCE_DAC_BUS_WIDTH-1:0] code_q;
  wire [HCE_LANES-1:0] clip_i;
  wire [HCE_LANES-1:0] clip_q;

  generate
    for (k = 0; k < HCE_LANES; k = k + 1) begin : g_out
      wire [VALUE_WIDTH-1:0] lane_i = value_i_s10[k*VALUE_WIDTH+:VALUE_WIDTH];
      wire [VALUE_WIDTH-1:0] lane_q = value_q_s10[k*VALUE_WIDTH+:VALUE_WIDTH];
      wire [VALUE_WIDTH-HCE_DAC_WIDTH:0] top_i = lane_i[VALUE_WIDTH-1:HCE_DAC_WIDTH-1];
      wire [VALUE_WIDTH-HCE_DAC_WIDTH:0] top_q = lane_q[VALUE_WIDTH-1:HCE_DAC_WIDTH-1];
      wire [HCE_DAC_WIDTH-1:0] rail_i = lane_i[VALUE_WIDTH-1] ? DAC_MIN : DAC_MAX;
      wire [HCE_DAC_WIDTH-1:0] rail_q = lane_q[VALUE_WIDTH-1] ? DAC_MIN : DAC_MAX;
      wire [HCE_DAC_WIDTH-1:0] z_i;
      wire [HCE_DAC_WIDTH-1:0] z_q;

      // In range when every bit from the DAC sign bit up is equal
      assign clip_i[k] = !((&top_i) || !(|top_i));
      assign clip_q[k] = !((&top_q) || !(|top_q));
      assign z_i = clip_i[k] ? rail_i : lane_i[HCE_DAC_WIDTH-1:0];
      assign z_q = clip_q[k] ? rail_q : lane_q[HCE_DAC_WIDTH-1:0];

      // Offset binary adds 2^15, which only flips the sign bit
      assign code_i[k*HCE_DAC_WIDTH+:HCE_DAC_WIDTH] = {
        z_i[HCE_DAC_WIDTH-1] ^ format_s10, z_i[HCE_DAC_WIDTH-2:0]
      };
      assign code_q[k*HCE_DAC_WIDTH+:HCE_DAC_WIDTH] = {
        z_q[HCE_DAC_WIDTH-1] ^ format_s10, z_q[HCE_DAC_WIDTH-2:0]
      };
    end
  endgenerate

  reg [HCE_LANES-1:0] clip_i_s11;
  reg [HCE_LANES-1:0] clip_q_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dac_i       <= {HCE_DAC_BUS_WIDTH{1'b0}};
      dac_q       <= {HCE_DAC_BUS_WIDTH{1'b0}};
      clip_i_s11  <= {HCE_LANES{1'b0}};
      clip_q_s11  <= {HCE_LANES{1'b0}};
      comb_sat_ev <= 1'b0;
    end else if (live) begin
      dac_i       <= code_i;
      dac_q       <= code_q;
      clip_i_s11  <= clip_i;
      clip_q_s11  <= clip_q;
      comb_sat_ev <= |{clip_i, clip_q};
    end else begin
      dac_i       <= {HCE_DAC_BUS_WIDTH{1'b0}};
      dac_q       <= {HCE_DAC_BUS_WIDTH{1'b0}};
      clip_i_s11  <= {HCE_LANES{1'b0}};
      clip_q_s11  <= {HCE_LANES{1'b0}};
      comb_sat_ev <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation counters
  // ---------------------------------------------------------------------------
  // The counts leave the unit from registers of their own, because the
  // counter registers also feed their own increment.
  wire [HCE_SAT_COUNT_WIDTH-1:0] sat_count_i;
  wire [HCE_SAT_COUNT_WIDTH-1:0] sat_count_q;

  hce_comb_sat_count u_sat_count_i (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(regs_sat_clear),
      .flags(clip_i_s11),
      .count(sat_count_i)
  );

  hce_comb_sat_count u_sat_count_q (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(regs_sat_clear),
      .flags(clip_q_s11),
      .count(sat_count_q)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_sat_i <= {HCE_SAT_COUNT_WIDTH{1'b0}};
      comb_sat_q <= {HCE_SAT_COUNT_WIDTH{1'b0}};
    end else begin
      comb_sat_i <= sat_count_i;
      comb_sat_q <= sat_count_q;
    end
  end

endmodule
