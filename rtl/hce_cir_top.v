// ============================================================================
// hce_cir_top.v  CIR accumulator top level
// ============================================================================

module hce_cir_top (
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
    adc_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_cir_params.vh"
  `include "hce_cir_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = HCE_CIR_ADDR_WIDTH;
  localparam DW = HCE_CIR_DATA_WIDTH;
  localparam CW = HCE_CIR_COUNT_WIDTH;
  localparam BUS = HCE_CIR_LANES * HCE_CIR_ADC_WIDTH;
  localparam KW = HCE_CIR_K_WIDTH;
  localparam SW = HCE_CIR_S_WIDTH;
  localparam NW = HCE_CIR_N_WIDTH;
  localparam NSW = HCE_CIR_TAU_WIDTH;
  localparam NLW = HCE_CIR_NL_WIDTH;
  localparam WW = HCE_CIR_W_WIDTH;
  localparam NFW = HCE_CIR_NF_WIDTH;
  localparam PFW = HCE_CIR_PF_WIDTH;
  localparam CODEW = HCE_CIR_CODE_WIDTH;
  localparam PHW = HCE_CIR_PHASE_WIDTH;
  localparam ABW = HCE_CIR_WORD_BITS;
  localparam RWW = ABW + 1;
  localparam AWORD = HCE_CIR_ACC_WORD_WIDTH;
  localparam HWORD = HCE_CIR_H_WORD_WIDTH;
  localparam HW = HCE_CIR_H_WIDTH;
  localparam PWR = HCE_CIR_POWER_WIDTH;
  localparam THW = HCE_CIR_THRESH_WIDTH;
  localparam FW = HCE_CIR_FRAC_WIDTH;
  localparam TSW = HCE_CIR_TS_WIDTH;
  localparam SCW = HCE_CIR_SCALE_WIDTH;
  localparam TAUW = HCE_CIR_TAU_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire [AW-1:0] s_axi_awaddr;
  input wire [2:0] s_axi_awprot;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [DW-1:0] s_axi_wdata;
  input wire [3:0] s_axi_wstrb;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  output wire [1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  input wire [AW-1:0] s_axi_araddr;
  input wire [2:0] s_axi_arprot;
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  output wire [DW-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire s_axi_rvalid;
  input wire s_axi_rready;
  input wire trigger;
  output wire irq;
  input wire [BUS-1:0] adc_i;
  input wire [BUS-1:0] adc_q;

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
  // Nets between the units
  // ---------------------------------------------------------------------------
  wire [CW-1:0] regs_count_s0;
  wire regs_start_s0;
  wire [1:0] regs_mode_s0;
  wire regs_abort_s0;
  wire regs_trig_ev;
  wire [CW-1:0] regs_trig_time;
  wire [KW-1:0] regs_k;
  wire [SW-1:0] regs_s;
  wire [NW-1:0] regs_n;
  wire [NSW-1:0] regs_ns;
  wire [NLW-1:0] regs_nl;
  wire [WW-1:0] regs_w;
  wire [NFW-1:0] regs_nf;
  wire [PFW-1:0] regs_pf;
  wire [CW-1:0] regs_start_time;
  wire [CODEW-1:0] regs_code;

  wire ctrl_busy_s2;
  wire ctrl_config_s2;
  wire ctrl_late_s2;
  wire [PHW-1:0] ctrl_phase;
  wire ctrl_valid;
  wire ctrl_valid_seen;
  wire ctrl_done_ev;

  wire acc_valid;
  wire acc_first;
  wire [ABW-1:0] acc_word;
  wire corr_start;
  wire det_start;
  wire stamp_start;
  wire flush;
  wire [KW-1:0] run_k;
  wire [SW-1:0] run_s;
  wire [CODEW-1:0] run_code;
  wire [RWW-1:0] run_words;
  wire [NSW-1:0] run_ns;
  wire [NLW-1:0] run_nl;
  wire [WW-1:0] run_w;
  wire [NFW-1:0] run_nf;
  wire [PFW-1:0] run_pf;
  wire [CW-1:0] run_t0;

  wire corr_rd_en;
  wire [ABW-1:0] corr_rd_addr;
  wire [AWORD-1:0] corr_rd_data;
  wire cir_wr_en;
  wire [ABW-1:0] cir_wr_addr;
  wire [HWORD-1:0] cir_wr_data;
  wire [HW-1:0] cir_or;

  wire det_rd_en;
  wire [ABW-1:0] det_rd_addr;
  wire host_rd_en;
  wire [ABW-1:0] host_rd_addr;
  wire [HWORD-1:0] cir_rd_data;

  wire [SCW-1:0] det_scale;
  wire [TAUW-1:0] det_peak_index;
  wire [PWR-1:0] det_peak_power;
  wire [PWR-1:0] det_noise;
  wire [THW-1:0] det_thresh;
  wire det_not_found;
  wire det_edge_at_start;
  wire [TAUW-1:0] det_edge_index;
  wire [PWR-1:0] det_edge_power;
  wire [PWR-1:0] det_before_power;
  wire [FW-1:0] stamp_frac;
  wire [TSW-1:0] stamp_ts;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  hce_cir_regs u_regs (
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
      .regs_count_s0    (regs_count_s0),
      .regs_start_s0    (regs_start_s0),
      .regs_mode_s0     (regs_mode_s0),
      .regs_abort_s0    (regs_abort_s0),
      .regs_trig_ev     (regs_trig_ev),
      .regs_trig_time   (regs_trig_time),
      .regs_k           (regs_k),
      .regs_s           (regs_s),
      .regs_n           (regs_n),
      .regs_ns          (regs_ns),
      .regs_nl          (regs_nl),
      .regs_w           (regs_w),
      .regs_nf          (regs_nf),
      .regs_pf          (regs_pf),
      .regs_start_time  (regs_start_time),
      .regs_code        (regs_code),
      .ctrl_busy_s2     (ctrl_busy_s2),
      .ctrl_config_s2   (ctrl_config_s2),
      .ctrl_late_s2     (ctrl_late_s2),
      .ctrl_phase       (ctrl_phase),
      .ctrl_valid       (ctrl_valid),
      .ctrl_valid_seen  (ctrl_valid_seen),
      .ctrl_done_ev     (ctrl_done_ev),
      .run_words        (run_words),
      .run_t0           (run_t0),
      .det_scale        (det_scale),
      .det_peak_index   (det_peak_index),
      .det_peak_power   (det_peak_power),
      .det_noise        (det_noise),
      .det_thresh       (det_thresh),
      .det_not_found    (det_not_found),
      .det_edge_at_start(det_edge_at_start),
      .det_edge_index   (det_edge_index),
      .det_edge_power   (det_edge_power),
      .det_before_power (det_before_power),
      .stamp_frac       (stamp_frac),
      .stamp_ts         (stamp_ts),
      .host_rd_en       (host_rd_en),
      .host_rd_addr     (host_rd_addr),
      .host_rd_data     (cir_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  hce_cir_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .regs_count_s0  (regs_count_s0),
      .regs_start_s0  (regs_start_s0),
      .regs_mode_s0   (regs_mode_s0),
      .regs_abort_s0  (regs_abort_s0),
      .regs_trig_ev   (regs_trig_ev),
      .regs_trig_time (regs_trig_time),
      .regs_k         (regs_k),
      .regs_s         (regs_s),
      .regs_n         (regs_n),
      .regs_ns        (regs_ns),
      .regs_nl        (regs_nl),
      .regs_w         (regs_w),
      .regs_nf        (regs_nf),
      .regs_pf        (regs_pf),
      .regs_start_time(regs_start_time),
      .regs_code      (regs_code),
      .ctrl_busy_s2   (ctrl_busy_s2),
      .ctrl_config_s2 (ctrl_config_s2),
      .ctrl_late_s2   (ctrl_late_s2),
      .ctrl_phase     (ctrl_phase),
      .ctrl_valid     (ctrl_valid),
      .ctrl_valid_seen(ctrl_valid_seen),
      .ctrl_done_ev   (ctrl_done_ev),
      .acc_valid      (acc_valid),
      .acc_first      (acc_first),
      .acc_word       (acc_word),
      .corr_start     (corr_start),
      .det_start      (det_start),
      .stamp_start    (stamp_start),
      .flush          (flush),
      .run_k          (run_k),
      .run_s          (run_s),
      .run_code       (run_code),
      .run_words      (run_words),
      .run_ns         (run_ns),
      .run_nl         (run_nl),
      .run_w          (run_w),
      .run_nf         (run_nf),
      .run_pf         (run_pf),
      .run_t0         (run_t0)
  );

  // ---------------------------------------------------------------------------
  // Accumulation
  // ---------------------------------------------------------------------------
  hce_cir_accum u_accum (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .adc_i       (adc_i),
      .adc_q       (adc_q),
      .acc_valid   (acc_valid),
      .acc_first   (acc_first),
      .acc_word    (acc_word),
      .flush       (flush),
      .corr_rd_en  (corr_rd_en),
      .corr_rd_addr(corr_rd_addr),
      .corr_rd_data(corr_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Correlator
  // ---------------------------------------------------------------------------
  hce_cir_corr u_corr (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .corr_start  (corr_start),
      .run_k       (run_k),
      .run_s       (run_s),
      .run_code    (run_code),
      .flush       (flush),
      .corr_rd_en  (corr_rd_en),
      .corr_rd_addr(corr_rd_addr),
      .corr_rd_data(corr_rd_data),
      .cir_wr_en   (cir_wr_en),
      .cir_wr_addr (cir_wr_addr),
      .cir_wr_data (cir_wr_data),
      .cir_or      (cir_or)
  );

  // ---------------------------------------------------------------------------
  // CIR memory
  // ---------------------------------------------------------------------------
  hce_cir_mem u_mem (
      .clk         (clk),
      .wr_en       (cir_wr_en),
      .wr_addr     (cir_wr_addr),
      .wr_data     (cir_wr_data),
      .det_rd_en   (det_rd_en),
      .det_rd_addr (det_rd_addr),
      .host_rd_en  (host_rd_en),
      .host_rd_addr(host_rd_addr),
      .rd_data     (cir_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Detector
  // ---------------------------------------------------------------------------
  hce_cir_detect u_detect (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .det_start        (det_start),
      .run_words        (run_words),
      .run_ns           (run_ns),
      .run_nl           (run_nl),
      .run_w            (run_w),
      .run_nf           (run_nf),
      .run_pf           (run_pf),
      .cir_or           (cir_or),
      .flush            (flush),
      .det_rd_en        (det_rd_en),
      .det_rd_addr      (det_rd_addr),
      .rd_data          (cir_rd_data),
      .det_scale        (det_scale),
      .det_peak_index   (det_peak_index),
      .det_peak_power   (det_peak_power),
      .det_noise        (det_noise),
      .det_thresh       (det_thresh),
      .det_not_found    (det_not_found),
      .det_edge_at_start(det_edge_at_start),
      .det_edge_index   (det_edge_index),
      .det_edge_power   (det_edge_power),
      .det_before_power (det_before_power)
  );

  // ---------------------------------------------------------------------------
  // Timestamp
  // ---------------------------------------------------------------------------
  hce_cir_stamp u_stamp (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .stamp_start      (stamp_start),
      .run_words        (run_words),
      .run_t0           (run_t0),
      .det_not_found    (det_not_found),
      .det_edge_at_start(det_edge_at_start),
      .det_edge_index   (det_edge_index),
      .det_edge_power   (det_edge_power),
      .det_before_power (det_before_power),
      .det_thresh       (det_thresh),
      .flush            (flush),
      .stamp_frac       (stamp_frac),
      .stamp_ts         (stamp_ts)
  );

endmodule
