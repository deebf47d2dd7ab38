// ============================================================================
// hce_noise.v  Gaussian noise source of one output
// ============================================================================

module hce_noise #(
    parameter OUTPUT_INDEX = 0
) (
    clk,
    rst_n,
    regs_noise_level,
    regs_noise_reseed,
    regs_seed,
    noise_i,
    noise_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_noise_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam LANES       = HCE_NOISE_LANES;
  localparam MRG_WIDTH   = 31;
  localparam TAPS        = HCE_NOISE_MRG_TAPS;
  localparam G_WIDTH     = HCE_NOISE_G_WIDTH;
  localparam LEVEL_WIDTH = 20;
  localparam MASK_DEPTH  = 13;   // ring to stage 4 of hce_noise_scale
  localparam [63:0] LCG_ADD      = (OUTPUT_INDEX == 0) ? HCE_NOISE_LCG_ADD_0 : HCE_NOISE_LCG_ADD_1;
  localparam [63:0] LCG_LEAP_ADD = (OUTPUT_INDEX == 0) ? HCE_NOISE_LCG_LEAP_ADD_0 :
                                                         HCE_NOISE_LCG_LEAP_ADD_1;
  // verilog_format: on

  input wire clk;
  input wire rst_n;
  input wire [LEVEL_WIDTH-1:0] regs_noise_level;
  input wire regs_noise_reseed;
  input wire [127:0] regs_seed;
  output wire [HCE_LANES*HCE_NOISE_WIDTH-1:0] noise_i;
  output wire [HCE_LANES*HCE_NOISE_WIDTH-1:0] noise_q;

  // ==========================================================================
  // Shape check
  // ==========================================================================
  // The step modules have fixed loop depths and the leap constants are made
  // for them, so a table generated for other depths is refused here.
  generate
    if (HCE_NOISE_LCG_DEPTH != 4 || HCE_NOISE_MRG_DEPTH != 8 || LANES != 2 * HCE_LANES ||
        TAPS != 5) begin : g_bad_shape
      hce_noise_table_does_not_match u_table_does_not_match ();
    end
  endgenerate

  // ==========================================================================
  // Restart engines and ring load
  // ==========================================================================
  wire lcg_load;
  wire mrg_load;
  wire [LANES*64-1:0] lcg_load_word;
  wire [LANES*MRG_WIDTH-1:0] mrg_load_word;
  wire seq_valid;

  hce_noise_restart #(
      .LCG_ADD(LCG_ADD)
  ) u_restart (
      .clk          (clk),
      .rst_n        (rst_n),
      .reseed       (regs_noise_reseed),
      .seed         (regs_seed),
      .lcg_load     (lcg_load),
      .lcg_load_word(lcg_load_word),
      .mrg_load     (mrg_load),
      .mrg_load_word(mrg_load_word),
      .seq_valid    (seq_valid)
  );

  // ==========================================================================
  // Start mask
  // ==========================================================================
  reg [MASK_DEPTH-1:0] valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= {MASK_DEPTH{1'b0}};
    else valid_q <= {valid_q[MASK_DEPTH-2:0], seq_valid};
  end

  // ==========================================================================
  // Level delay
  // ==========================================================================
  // The level waits one clock here, because the combiner takes the noise one
  // clock after the transform's extra stage and a write must still reach the
  // same DAC word. Each scale lane then registers its own copy.
  reg [LEVEL_WIDTH-1:0] level_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) level_q <= {LEVEL_WIDTH{1'b0}};
    else level_q <= regs_noise_level;
  end

  // ==========================================================================
  // Recurrence rings
  // ==========================================================================
  // Each LCG lane leaps 32 values through its 4-stage loop and each MRG lane
  // 64 values through its 8-stage loop, in the leap-ahead form of the LCG
  // architecture of Hardware Accelerated Scalable Parallel Random Number
  // Generators, chapter 3. Every MRG lane reads the last five values of the
  // block from 8 clocks before.
  wire [LANES*64-1:0] lcg_value;
  wire [LANES*MRG_WIDTH-1:0] mrg_value;
  wire [TAPS*MRG_WIDTH-1:0] mrg_history;

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_history
      assign mrg_history[tap*MRG_WIDTH+:MRG_WIDTH] = mrg_value[(LANES-1-tap)*MRG_WIDTH+:MRG_WIDTH];
    end
  endgenerate

  // ==========================================================================
  // Lanes
  // ==========================================================================
  wire [LANES*HCE_NOISE_WIDTH-1:0] noise;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [G_WIDTH-1:0] magnitude;
      wire sign;

      hce_noise_lcg_step #(
          .MULT(HCE_NOISE_LCG_LEAP_MULT),
          .ADD (LCG_LEAP_ADD)
      ) u_lcg (
          .clk       (clk),
          .load      (lcg_load),
          .load_value(lcg_load_word[lane*64+:64]),
          .state     (lcg_value[lane*64+:64])
      );

      hce_noise_mrg_step #(
          .COEF(HCE_NOISE_MRG_LEAP[lane*TAPS*MRG_WIDTH+:TAPS*MRG_WIDTH])
      ) u_mrg (
          .clk       (clk),
          .load      (mrg_load),
          .load_value(mrg_load_word[lane*MRG_WIDTH+:MRG_WIDTH]),
          .history   (mrg_history),
          .value     (mrg_value[lane*MRG_WIDTH+:MRG_WIDTH])
      );

      hce_noise_gauss u_gauss (
          .clk      (clk),
          .lcg      (lcg_value[lane*64+:64]),
          .mrg      (mrg_value[lane*MRG_WIDTH+:MRG_WIDTH]),
          .magnitude(magnitude),
          .sign     (sign)
      );

      hce_noise_scale u_scale (
          .clk      (clk),
          .rst_n    (rst_n),
          .magnitude(magnitude),
          .sign     (sign),
          .valid    (valid_q[MASK_DEPTH-1]),
          .level    (level_q),
          .noise    (noise[lane*HCE_NOISE_WIDTH+:HCE_NOISE_WIDTH])
      );
    end
  endgenerate

  // ==========================================================================
  // Outputs, I from even and Q from odd values
  // ==========================================================================
  genvar k;
  generate
    for (k = 0; k < HCE_LANES; k = k + 1) begin : g_out
      assign noise_i[k*HCE_NOISE_WIDTH+:HCE_NOISE_WIDTH] = noise[(2*k)*HCE_NOISE_WIDTH+:HCE_NOISE_WIDTH];
      assign noise_q[k*HCE_NOISE_WIDTH+:HCE_NOISE_WIDTH] = noise[(2*k+1)*HCE_NOISE_WIDTH+:HCE_NOISE_WIDTH];
    end
  endgenerate

endmodule
