// ============================================================================
// hce_host.v  Host side: register unit and sequencer
// ============================================================================

module hce_host (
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
    regs_att,
    regs_format,
    regs_noise_level,
    regs_noise_reseed,
    regs_seed,
    regs_sat_clear,
    tc_clamp_ev,
    comb_sat_ev,
    comb_sat_i,
    comb_sat_q,
    seq_pend_fields,
    seq_pend_mask,
    seq_pend_valid,
    seq_apply,
    seq_apply_lane
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_regmap.vh"
  `include "hce_record.vh"
  `include "hce_noise_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter [3:0] BUILD = HCE_BUILD_DUPLEX;
  parameter [127:0] SEED_RESET_0 = HCE_NOISE_SEED_RESET_0;
  parameter [127:0] SEED_RESET_1 = HCE_NOISE_SEED_RESET_1;

  localparam NOISE_LEVEL_WIDTH = 20;
  localparam SEED_WIDTH = 128;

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
  output wire [HCE_OUTPUTS*HCE_ATT_WIDTH-1:0] regs_att;
  output wire [HCE_OUTPUTS-1:0] regs_format;
  output wire [HCE_OUTPUTS*NOISE_LEVEL_WIDTH-1:0] regs_noise_level;
  output wire [HCE_OUTPUTS-1:0] regs_noise_reseed;
  output wire [HCE_OUTPUTS*SEED_WIDTH-1:0] regs_seed;
  output wire [HCE_OUTPUTS-1:0] regs_sat_clear;
  input wire [HCE_TAPS-1:0] tc_clamp_ev;
  input wire [HCE_OUTPUTS-1:0] comb_sat_ev;
  input wire [HCE_OUTPUTS*HCE_SAT_COUNT_WIDTH-1:0] comb_sat_i;
  input wire [HCE_OUTPUTS*HCE_SAT_COUNT_WIDTH-1:0] comb_sat_q;
  output wire [HCE_TAPS*HCE_TF_WIDTH-1:0] seq_pend_fields;
  output wire [HCE_TAPS-1:0] seq_pend_mask;
  output wire seq_pend_valid;
  output wire seq_apply;
  output wire [HCE_LANE_BITS-1:0] seq_apply_lane;

  // ---------------------------------------------------------------------------
  // Host port and events between the units
  // ---------------------------------------------------------------------------
  wire [HCE_COUNT_WIDTH-1:0] regs_count;
  wire regs_trig;
  wire [HCE_COUNT_WIDTH-1:0] regs_trig_time;
  wire host_wr_valid;
  wire [HCE_ADDR_WIDTH-1:0] host_wr_addr;
  wire [HCE_DATA_WIDTH-1:0] host_wr_data;
  wire host_rd_valid;
  wire [HCE_ADDR_WIDTH-1:0] host_rd_addr;
  wire [HCE_COUNT_WIDTH-1:0] host_count;
  wire host_wr_err;
  wire host_wr_late;
  wire host_wr_busy;
  wire host_wr_prog_err;
  wire [1:0] host_wr_bank_free;
  wire [HCE_DATA_WIDTH-1:0] host_rd_data;
  wire host_rd_err;
  wire host_ram_done;
  wire [HCE_DATA_WIDTH-1:0] host_ram_data;
  wire seq_ev_late;
  wire seq_ev_prog_err;
  wire seq_ev_underrun;
  wire seq_ev_commit;
  wire seq_ev_bank0_free;
  wire seq_ev_bank1_free;
  wire seq_ev_play_end;

  hce_regs #(
      .BUILD       (BUILD),
      .SEED_RESET_0(SEED_RESET_0),
      .SEED_RESET_1(SEED_RESET_1)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .regs_count       (regs_count),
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
      .seq_ev_late      (seq_ev_late),
      .seq_ev_prog_err  (seq_ev_prog_err),
      .seq_ev_underrun  (seq_ev_underrun),
      .seq_ev_commit    (seq_ev_commit),
      .seq_ev_bank0_free(seq_ev_bank0_free),
      .seq_ev_bank1_free(seq_ev_bank1_free),
      .seq_ev_play_end  (seq_ev_play_end),
      .host_wr_valid    (host_wr_valid),
      .host_wr_addr     (host_wr_addr),
      .host_wr_data     (host_wr_data),
      .host_rd_valid    (host_rd_valid),
      .host_rd_addr     (host_rd_addr),
      .host_count       (host_count),
      .host_wr_err      (host_wr_err),
      .host_wr_late     (host_wr_late),
      .host_wr_busy     (host_wr_busy),
      .host_wr_prog_err (host_wr_prog_err),
      .host_wr_bank_free(host_wr_bank_free),
      .host_rd_data     (host_rd_data),
      .host_rd_err      (host_rd_err),
      .host_ram_done    (host_ram_done),
      .host_ram_data    (host_ram_data),
      .regs_trig        (regs_trig),
      .regs_trig_time   (regs_trig_time)
  );

  hce_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_count       (regs_count),
      .host_wr_valid    (host_wr_valid),
      .host_wr_addr     (host_wr_addr),
      .host_wr_data     (host_wr_data),
      .host_rd_valid    (host_rd_valid),
      .host_rd_addr     (host_rd_addr),
      .host_count       (host_count),
      .host_wr_err      (host_wr_err),
      .host_wr_late     (host_wr_late),
      .host_wr_busy     (host_wr_busy),
      .host_wr_prog_err (host_wr_prog_err),
      .host_wr_bank_free(host_wr_bank_free),
      .host_rd_data     (host_rd_data),
      .host_rd_err      (host_rd_err),
      .host_ram_done    (host_ram_done),
      .host_ram_data    (host_ram_data),
      .regs_trig        (regs_trig),
      .regs_trig_time   (regs_trig_time),
      .seq_pend_fields  (seq_pend_fields),
      .seq_pend_mask    (seq_pend_mask),
      .seq_pend_valid   (seq_pend_valid),
      .seq_apply        (seq_apply),
      .seq_apply_lane   (seq_apply_lane),
      .seq_ev_late      (seq_ev_late),
      .seq_ev_prog_err  (seq_ev_prog_err),
      .seq_ev_underrun  (seq_ev_underrun),
      .seq_ev_commit    (seq_ev_commit),
      .seq_ev_bank0_free(seq_ev_bank0_free),
      .seq_ev_bank1_free(seq_ev_bank1_free),
      .seq_ev_play_end  (seq_ev_play_end)
  );

endmodule
