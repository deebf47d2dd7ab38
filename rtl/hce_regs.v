// ============================================================================
// hce_regs.v  Register unit: AXI4-Lite front end, register file, timebase
// ============================================================================

module hce_regs (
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
    regs_count,
    regs_trig,
    regs_trig_time,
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
    seq_ev_late,
    seq_ev_prog_err,
    seq_ev_underrun,
    seq_ev_commit,
    seq_ev_bank0_free,
    seq_ev_bank1_free,
    seq_ev_play_end,
    host_wr_valid,
    host_wr_addr,
    host_wr_data,
    host_rd_valid,
    host_rd_addr,
    host_count,
    host_wr_err,
    host_wr_late,
    host_wr_busy,
    host_wr_prog_err,
    host_wr_bank_free,
    host_rd_data,
    host_rd_err,
    host_ram_done,
    host_ram_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter [3:0] BUILD = HCE_BUILD_DUPLEX;
  parameter [127:0] SEED_RESET_0 = 128'd0;
  parameter [127:0] SEED_RESET_1 = 128'd0;

  localparam AW = HCE_ADDR_WIDTH;
  localparam DW = HCE_DATA_WIDTH;
  localparam CW = HCE_COUNT_WIDTH;
  localparam NOISE_WIDTH = 20;
  localparam SEED_WIDTH = 128;

  input wire clk;
  input wire rst_n;

  input wire [AW-1:0] s_axi_awaddr;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] s_axi_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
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
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] s_axi_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  output wire [DW-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire s_axi_rvalid;
  input wire s_axi_rready;

  input wire trigger;
  output wire irq;

  output wire [CW-1:0] regs_count;
  output wire regs_trig;
  output wire [CW-1:0] regs_trig_time;
  output wire [HCE_OUTPUTS*HCE_ATT_WIDTH-1:0] regs_att;
  output wire [HCE_OUTPUTS-1:0] regs_format;
  output wire [HCE_OUTPUTS*NOISE_WIDTH-1:0] regs_noise_level;
  output wire [HCE_OUTPUTS-1:0] regs_noise_reseed;
  output wire [HCE_OUTPUTS*SEED_WIDTH-1:0] regs_seed;
  output wire [HCE_OUTPUTS-1:0] regs_sat_clear;

  input wire [HCE_TAPS-1:0] tc_clamp_ev;
  input wire [HCE_OUTPUTS-1:0] comb_sat_ev;
  input wire [HCE_OUTPUTS*HCE_SAT_COUNT_WIDTH-1:0] comb_sat_i;
  input wire [HCE_OUTPUTS*HCE_SAT_COUNT_WIDTH-1:0] comb_sat_q;
  input wire seq_ev_late;
  input wire seq_ev_prog_err;
  input wire seq_ev_underrun;
  input wire seq_ev_commit;
  input wire seq_ev_bank0_free;
  input wire seq_ev_bank1_free;
  input wire seq_ev_play_end;

  output wire host_wr_valid;
  output wire [AW-1:0] host_wr_addr;
  output wire [DW-1:0] host_wr_data;
  output wire host_rd_valid;
  output wire [AW-1:0] host_rd_addr;
  output reg [CW-1:0] host_count;
  input wire host_wr_err;
  input wire host_wr_late;
  input wire host_wr_busy;
  input wire host_wr_prog_err;
  input wire [1:0] host_wr_bank_free;
  input wire [DW-1:0] host_rd_data;
  input wire host_rd_err;
  input wire host_ram_done;
  input wire [DW-1:0] host_ram_data;

  // ---------------------------------------------------------------------------
  // Timebase
  // ---------------------------------------------------------------------------
  hce_regs_timebase u_timebase (
      .clk           (clk),
      .rst_n         (rst_n),
      .trigger       (trigger),
      .regs_count    (regs_count),
      .regs_trig     (regs_trig),
      .regs_trig_time(regs_trig_time)
  );

  // The count of the acceptance clock k, 4k, during clock k
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_count <= {CW{1'b0}};
    end else begin
      host_count <= regs_count;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite front end
  // ---------------------------------------------------------------------------
  wire wr_valid_s0;
  wire [AW-1:0] wr_addr_s0;
  wire [DW-1:0] wr_data_s0;
  wire [3:0] wr_strb_s0;
  wire rd_valid_s0;
  wire [AW-1:0] rd_addr_s0;
  wire b_push;
  wire [1:0] b_resp;
  wire r_push;
  wire [DW-1:0] r_data;
  wire [1:0] r_resp;

  hce_regs_axi u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .wr_valid_s0  (wr_valid_s0),
      .wr_addr_s0   (wr_addr_s0),
      .wr_data_s0   (wr_data_s0),
      .wr_strb_s0   (wr_strb_s0),
      .rd_valid_s0  (rd_valid_s0),
      .rd_addr_s0   (rd_addr_s0),
      .b_push       (b_push),
      .b_resp       (b_resp),
      .r_push       (r_push),
      .r_data       (r_data),
      .r_resp       (r_resp),
      .ram_done     (host_ram_done)
  );

  assign host_wr_addr = wr_addr_s0;
  assign host_wr_data = wr_data_s0;
  assign host_rd_addr = rd_addr_s0;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  hce_regs_file #(
      .BUILD       (BUILD),
      .SEED_RESET_0(SEED_RESET_0),
      .SEED_RESET_1(SEED_RESET_1)
  ) u_file (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_count       (host_count),
      .wr_valid_s0      (wr_valid_s0),
      .wr_addr_s0       (wr_addr_s0),
      .wr_data_s0       (wr_data_s0),
      .wr_strb_s0       (wr_strb_s0),
      .rd_valid_s0      (rd_valid_s0),
      .rd_addr_s0       (rd_addr_s0),
      .b_push           (b_push),
      .b_resp           (b_resp),
      .r_push           (r_push),
      .r_data           (r_data),
      .r_resp           (r_resp),
      .irq              (irq),
      .regs_trig        (regs_trig),
      .regs_trig_time   (regs_trig_time),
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
      .host_rd_valid    (host_rd_valid),
      .host_wr_err      (host_wr_err),
      .host_wr_late     (host_wr_late),
      .host_wr_busy     (host_wr_busy),
      .host_wr_prog_err (host_wr_prog_err),
      .host_wr_bank_free(host_wr_bank_free),
      .host_rd_data     (host_rd_data),
      .host_rd_err      (host_rd_err),
      .host_ram_done    (host_ram_done),
      .host_ram_data    (host_ram_data)
  );

endmodule
