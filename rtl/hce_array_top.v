// ============================================================================
// hce_array_top.v  Array build top level
// ============================================================================

module hce_array_top (
    clk,
    rst_n,
    s_axi_awaddr,
    s_axi_awprot,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_araddr,
    s_axi_arprot,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rvalid,
    s_axi_rready,
    trigger,
    irq,
    adc_i,
    adc_q,
    dac_0_i,
    dac_0_q,
    dac_1_i,
    dac_1_q
);

  `include "hce_params.vh"
  `include "hce_regmap.vh"
  `include "hce_record.vh"
  `include "hce_noise_table.vh"

  localparam ELEMENTS = HCE_TAPS * HCE_LANES;
  localparam SAMPLE_ELEMENT = 2 * HCE_INTERP_WIDTH;
  localparam COEF_ELEMENT = 2 * HCE_COEF_WIDTH;
  localparam NOISE_LEVEL_WIDTH = 20;
  localparam SEED_WIDTH = 128;
  localparam NOISE_BUS_WIDTH = HCE_LANES * HCE_NOISE_WIDTH;
  localparam OFFSET_BUS_WIDTH = ELEMENTS * HCE_OFFSET_SEL_WIDTH;
  localparam MU_BUS_WIDTH = ELEMENTS * HCE_MU_WIDTH;
  localparam COEF_BUS_WIDTH = ELEMENTS * COEF_ELEMENT;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [HCE_ADDR_WIDTH-1:0] s_axi_awaddr;
  input wire [2:0] s_axi_awprot;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [HCE_DATA_WIDTH-1:0] s_axi_wdata;
  input wire [HCE_DATA_WIDTH/8-1:0] s_axi_wstrb;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  output wire [1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  input wire [HCE_ADDR_WIDTH-1:0] s_axi_araddr;
  input wire [2:0] s_axi_arprot;
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  output wire [HCE_DATA_WIDTH-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire s_axi_rvalid;
  input wire s_axi_rready;
  input wire trigger;
  output wire irq;
  input wire [HCE_ADC_BUS_WIDTH-1:0] adc_i;
  input wire [HCE_ADC_BUS_WIDTH-1:0] adc_q;
  output wire [HCE_DAC_BUS_WIDTH-1:0] dac_0_i;
  output wire [HCE_DAC_BUS_WIDTH-1:0] dac_0_q;
  output wire [HCE_DAC_BUS_WIDTH-1:0] dac_1_i;
  output wire [HCE_DAC_BUS_WIDTH-1:0] dac_1_q;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  wire rst_sync_n;

  hce_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Registers and sequencer
  // ---------------------------------------------------------------------------
  wire [HCE_OUTPUTS*HCE_ATT_WIDTH-1:0] regs_att;
  wire [HCE_OUTPUTS-1:0] regs_format;
  wire [HCE_OUTPUTS*NOISE_LEVEL_WIDTH-1:0] regs_noise_level;
  wire [HCE_OUTPUTS-1:0] regs_noise_reseed;
  wire [HCE_OUTPUTS*SEED_WIDTH-1:0] regs_seed;
  wire [HCE_OUTPUTS-1:0] regs_sat_clear;

  wire [HCE_TAPS*HCE_TF_WIDTH-1:0] seq_pend_fields;
  wire [HCE_TAPS-1:0] seq_pend_mask;
  wire seq_pend_valid;
  wire seq_apply;
  wire [HCE_LANE_BITS-1:0] seq_apply_lane;

  wire [HCE_TAPS-1:0] tc_clamp_ev;
  wire [HCE_OUTPUTS-1:0] comb_sat_ev;
  wire [HCE_OUTPUTS*HCE_SAT_COUNT_WIDTH-1:0] comb_sat_i;
  wire [HCE_OUTPUTS*HCE_SAT_COUNT_WIDTH-1:0] comb_sat_q;

  hce_host #(
      .BUILD       (HCE_BUILD_ARRAY),
      .SEED_RESET_0(HCE_NOISE_SEED_RESET_0),
      .SEED_RESET_1(HCE_NOISE_SEED_RESET_1)
  ) u_host (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .s_axi_awaddr     (s_axi_awaddr),
      .s_axi_awprot     (s_axi_awprot),
      .s_axi_awvalid    (s_axi_awvalid),
      .s_axi_awready    (s_axi_awready),
      .s_axi_wdata      (s_axi_wdata),
      .s_axi_wstrb      (s_axi_wstrb),
      .s_axi_wvalid     (s_axi_wvalid),
      .s_axi_wready     (s_axi_wready),
      .s_axi_bresp      (s_axi_bresp),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .s_axi_araddr     (s_axi_araddr),
      .s_axi_arprot     (s_axi_arprot),
      .s_axi_arvalid    (s_axi_arvalid),
      .s_axi_arready    (s_axi_arready),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     (s_axi_rready),
      .trigger          (trigger),
      .irq              (irq),
      .regs_att         (regs_att),
      .regs_format      (regs_format),
      .regs_noise_level (regs_noise_level),
      .regs_noise_reseed(regs_noise_reseed),
      .regs_seed        (regs_seed),
      .regs_sat_clear   (regs_sat_clear),
      .tc_clamp_ev      (tc_clamp_ev),
      .comb_sat_ev      (comb_sat_ev),
      .comb_sat_i       (comb_sat_i),
      .comb_sat_q       (comb_sat_q),
      .seq_pend_fields  (seq_pend_fields),
      .seq_pend_mask    (seq_pend_mask),
      .seq_pend_valid   (seq_pend_valid),
      .seq_apply        (seq_apply),
      .seq_apply_lane   (seq_apply_lane)
  );

  // ---------------------------------------------------------------------------
  // Tap controller, delays and phases of both outputs
  // ---------------------------------------------------------------------------
  wire [HCE_TAPS*HCE_ROW_ADDR_WIDTH-1:0] tc_row;
  wire [ELEMENTS-1:0] tc_sel;
  wire [HCE_OUTPUTS*OFFSET_BUS_WIDTH-1:0] tc_offset;
  wire [HCE_OUTPUTS*MU_BUS_WIDTH-1:0] tc_mu;
  wire [HCE_OUTPUTS*COEF_BUS_WIDTH-1:0] tc_coef;

  hce_tap_ctrl #(
      .OUTPUTS(HCE_OUTPUTS)
  ) u_tap_ctrl (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .seq_pend_fields(seq_pend_fields),
      .seq_pend_mask  (seq_pend_mask),
      .seq_pend_valid (seq_pend_valid),
      .seq_apply      (seq_apply),
      .seq_apply_lane (seq_apply_lane),
      .tc_row         (tc_row),
      .tc_sel         (tc_sel),
      .tc_offset      (tc_offset),
      .tc_mu          (tc_mu),
      .tc_coef        (tc_coef),
      .tc_clamp_ev    (tc_clamp_ev)
  );

  // ---------------------------------------------------------------------------
  // Delay memory shared by both outputs
  // ---------------------------------------------------------------------------
  // One block read per tap serves both Farrow banks. The tap controller places
  // each block to hold the windows of both outputs, offsets included.
  wire [HCE_TAPS*HCE_BLOCK_WIDTH-1:0] mem_block;
  wire [HCE_TAPS*HCE_BLOCK_WIDTH-1:0] mem_block_prev;

  hce_delay_mem u_delay_mem (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .adc_i         (adc_i),
      .adc_q         (adc_q),
      .tc_row        (tc_row),
      .mem_block     (mem_block),
      .mem_block_prev(mem_block_prev)
  );

  // ---------------------------------------------------------------------------
  // Output 0
  // ---------------------------------------------------------------------------
  wire [ELEMENTS*SAMPLE_ELEMENT-1:0] fb_0_y;

  hce_farrow_bank u_farrow_bank_0 (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .mem_block     (mem_block),
      .mem_block_prev(mem_block_prev),
      .tc_sel        (tc_sel),
      .tc_offset     (tc_offset[0*OFFSET_BUS_WIDTH+:OFFSET_BUS_WIDTH]),
      .tc_mu         (tc_mu[0*MU_BUS_WIDTH+:MU_BUS_WIDTH]),
      .fb_y          (fb_0_y)
  );

  wire [NOISE_BUS_WIDTH-1:0] noise_0_i;
  wire [NOISE_BUS_WIDTH-1:0] noise_0_q;

  hce_noise #(
      .OUTPUT_INDEX(0)
  ) u_noise_0 (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .regs_noise_level (regs_noise_level[0*NOISE_LEVEL_WIDTH+:NOISE_LEVEL_WIDTH]),
      .regs_noise_reseed(regs_noise_reseed[0]),
      .regs_seed        (regs_seed[0*SEED_WIDTH+:SEED_WIDTH]),
      .noise_i          (noise_0_i),
      .noise_q          (noise_0_q)
  );

  hce_combiner u_combiner_0 (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .fb_y          (fb_0_y),
      .tc_coef       (tc_coef[0*COEF_BUS_WIDTH+:COEF_BUS_WIDTH]),
      .noise_i       (noise_0_i),
      .noise_q       (noise_0_q),
      .regs_att      (regs_att[0*HCE_ATT_WIDTH+:HCE_ATT_WIDTH]),
      .regs_format   (regs_format[0]),
      .regs_sat_clear(regs_sat_clear[0]),
      .dac_i         (dac_0_i),
      .dac_q         (dac_0_q),
      .comb_sat_ev   (comb_sat_ev[0]),
      .comb_sat_i    (comb_sat_i[0*HCE_SAT_COUNT_WIDTH+:HCE_SAT_COUNT_WIDTH]),
      .comb_sat_q    (comb_sat_q[0*HCE_SAT_COUNT_WIDTH+:HCE_SAT_COUNT_WIDTH])
  );

  // ---------------------------------------------------------------------------
  // Output 1
  // ---------------------------------------------------------------------------
  wire [ELEMENTS*SAMPLE_ELEMENT-1:0] fb_1_y;

  hce_farrow_bank u_farrow_bank_1 (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .mem_block     (mem_block),
      .mem_block_prev(mem_block_prev),
      .tc_sel        (tc_sel),
      .tc_offset     (tc_offset[1*OFFSET_BUS_WIDTH+:OFFSET_BUS_WIDTH]),
      .tc_mu         (tc_mu[1*MU_BUS_WIDTH+:MU_BUS_WIDTH]),
      .fb_y          (fb_1_y)
  );

  wire [NOISE_BUS_WIDTH-1:0] noise_1_i;
  wire [NOISE_BUS_WIDTH-1:0] noise_1_q;

  hce_noise #(
      .OUTPUT_INDEX(1)
  ) u_noise_1 (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .regs_noise_level (regs_noise_level[1*NOISE_LEVEL_WIDTH+:NOISE_LEVEL_WIDTH]),
      .regs_noise_reseed(regs_noise_reseed[1]),
      .regs_seed        (regs_seed[1*SEED_WIDTH+:SEED_WIDTH]),
      .noise_i          (noise_1_i),
      .noise_q          (noise_1_q)
  );

  hce_combiner u_combiner_1 (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .fb_y          (fb_1_y),
      .tc_coef       (tc_coef[1*COEF_BUS_WIDTH+:COEF_BUS_WIDTH]),
      .noise_i       (noise_1_i),
      .noise_q       (noise_1_q),
      .regs_att      (regs_att[1*HCE_ATT_WIDTH+:HCE_ATT_WIDTH]),
      .regs_format   (regs_format[1]),
      .regs_sat_clear(regs_sat_clear[1]),
      .dac_i         (dac_1_i),
      .dac_q         (dac_1_q),
      .comb_sat_ev   (comb_sat_ev[1]),
      .comb_sat_i    (comb_sat_i[1*HCE_SAT_COUNT_WIDTH+:HCE_SAT_COUNT_WIDTH]),
      .comb_sat_q    (comb_sat_q[1*HCE_SAT_COUNT_WIDTH+:HCE_SAT_COUNT_WIDTH])
  );

endmodule
