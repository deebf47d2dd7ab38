// ============================================================================
// hce_pnr_noise_lane.v  One lane of noise source 0, for layout
// ============================================================================

// The restart engines, level register and start mask of the noise source
// are not included, and the MRG history of the other lanes is an input.
module hce_pnr_noise_lane (
    clk,
    rst_n,
    lcg_load,
    lcg_load_word,
    mrg_load,
    mrg_load_word,
    mrg_history,
    valid,
    level,
    noise
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_noise_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MRG_WIDTH = 31;
  localparam TAPS = HCE_NOISE_MRG_TAPS;
  localparam G_WIDTH = HCE_NOISE_G_WIDTH;
  localparam LEVEL_WIDTH = 20;

  input wire clk;
  input wire rst_n;
  input wire lcg_load;
  input wire [63:0] lcg_load_word;
  input wire mrg_load;
  input wire [MRG_WIDTH-1:0] mrg_load_word;
  input wire [TAPS*MRG_WIDTH-1:0] mrg_history;
  input wire valid;
  input wire [LEVEL_WIDTH-1:0] level;
  output wire [HCE_NOISE_WIDTH-1:0] noise;

  wire [63:0] lcg_value;
  wire [MRG_WIDTH-1:0] mrg_value;
  wire [G_WIDTH-1:0] magnitude;
  wire sign;

  hce_noise_lcg_step #(
      .MULT(HCE_NOISE_LCG_LEAP_MULT),
      .ADD (HCE_NOISE_LCG_LEAP_ADD_0)
  ) u_lcg (
      .clk       (clk),
      .load      (lcg_load),
      .load_value(lcg_load_word),
      .state     (lcg_value)
  );

  hce_noise_mrg_step #(
      .COEF(HCE_NOISE_MRG_LEAP[0+:TAPS*MRG_WIDTH])
  ) u_mrg (
      .clk       (clk),
      .load      (mrg_load),
      .load_value(mrg_load_word),
      .history   (mrg_history),
      .value     (mrg_value)
  );

  hce_noise_gauss u_gauss (
      .clk      (clk),
      .lcg      (lcg_value),
      .mrg      (mrg_value),
      .magnitude(magnitude),
      .sign     (sign)
  );

  hce_noise_scale u_scale (
      .clk      (clk),
      .rst_n    (rst_n),
      .magnitude(magnitude),
      .sign     (sign),
      .valid    (valid),
      .level    (level),
      .noise    (noise)
  );

endmodule
