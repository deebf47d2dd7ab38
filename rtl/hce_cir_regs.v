// ============================================================================
// hce_cir_regs.v  CIR register unit: AXI4-Lite, registers, status, window
// ============================================================================

module hce_cir_regs (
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
    regs_count_s0,
    regs_start_s0,
    regs_mode_s0,
    regs_abort_s0,
    regs_trig_ev,
    regs_trig_time,
    regs_k,
    regs_s,
    regs_n,
    regs_ns,
    regs_nl,
    regs_w,
    regs_nf,
    regs_pf,
    regs_start_time,
    regs_code,
    ctrl_busy_s2,
    ctrl_config_s2,
    ctrl_late_s2,
    ctrl_phase,
    ctrl_valid,
    ctrl_valid_seen,
    ctrl_done_ev,
    run_words,
    run_t0,
    det_scale,
    det_peak_index,
    det_peak_power,
    det_noise,
    det_thresh,
    det_not_found,
    det_edge_at_start,
    det_edge_index,
    det_edge_power,
    det_before_power,
    stamp_frac,
    stamp_ts,
    host_rd_en,
    host_rd_addr,
    host_rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_cir_params.vh"
  `include "hce_cir_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = HCE_CIR_ADDR_WIDTH;
  localparam DW = HCE_CIR_DATA_WIDTH;
  localparam CW = HCE_CIR_COUNT_WIDTH;
  localparam STW = HCE_CIR_STATUS_WIDTH;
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
  localparam HW = HCE_CIR_H_WORD_WIDTH;
  localparam PWR = HCE_CIR_POWER_WIDTH;
  localparam THW = HCE_CIR_THRESH_WIDTH;
  localparam FW = HCE_CIR_FRAC_WIDTH;
  localparam TSW = HCE_CIR_TS_WIDTH;
  localparam SCW = HCE_CIR_SCALE_WIDTH;
  localparam TAUW = HCE_CIR_TAU_WIDTH;
  localparam RESULTS = 20;
  localparam RESULT_SLOTS = 32;
  localparam CODE_TOP = CODEW - (HCE_CIR_CODE_REGS - 1) * DW;
  localparam [31:0] CODE_LAST_INDEX = HCE_CIR_CODE_REGS - 1;
  localparam [2:0] CODE_LAST = CODE_LAST_INDEX[2:0];

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  localparam [DW-1:0] LEADS_VALUE = {16'd0, HCE_CIR_L1[7:0], HCE_CIR_L0[7:0]};
  localparam [DW-1:0] DONE_FIXED_VALUE = HCE_CIR_DONE_FIXED;

  // ---------------------------------------------------------------------------
  // Register selects
  // ---------------------------------------------------------------------------
  localparam [4:0] SEL_NONE = 5'd0;
  localparam [4:0] SEL_ID = 5'd1;
  localparam [4:0] SEL_LEADS = 5'd2;
  localparam [4:0] SEL_DONE_FIXED = 5'd3;
  localparam [4:0] SEL_CTRL = 5'd4;
  localparam [4:0] SEL_STATE = 5'd5;
  localparam [4:0] SEL_STATUS = 5'd6;
  localparam [4:0] SEL_IRQ_EN = 5'd7;
  localparam [4:0] SEL_COUNT_LO = 5'd8;
  localparam [4:0] SEL_COUNT_HI = 5'd9;
  localparam [4:0] SEL_TRIG_LO = 5'd10;
  localparam [4:0] SEL_TRIG_HI = 5'd11;
  localparam [4:0] SEL_CODE_LEN = 5'd12;
  localparam [4:0] SEL_SPACING = 5'd13;
  localparam [4:0] SEL_SYMBOLS = 5'd14;
  localparam [4:0] SEL_NOISE_WIN = 5'd15;
  localparam [4:0] SEL_SEARCH = 5'd16;
  localparam [4:0] SEL_THRESH = 5'd17;
  localparam [4:0] SEL_START_LO = 5'd18;
  localparam [4:0] SEL_START_HI = 5'd19;
  localparam [4:0] SEL_CODE = 5'd20;
  localparam [4:0] SEL_RESULT = 5'd21;
  localparam [4:0] SEL_WINDOW = 5'd22;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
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
  output reg irq;

  output reg [CW-1:0] regs_count_s0;
  output wire regs_start_s0;
  output wire [1:0] regs_mode_s0;
  output wire regs_abort_s0;
  output reg regs_trig_ev;
  output wire [CW-1:0] regs_trig_time;
  output reg [KW-1:0] regs_k;
  output reg [SW-1:0] regs_s;
  output reg [NW-1:0] regs_n;
  output reg [NSW-1:0] regs_ns;
  output reg [NLW-1:0] regs_nl;
  output reg [WW-1:0] regs_w;
  output reg [NFW-1:0] regs_nf;
  output reg [PFW-1:0] regs_pf;
  output reg [CW-1:0] regs_start_time;
  output reg [CODEW-1:0] regs_code;

  input wire ctrl_busy_s2;
  input wire ctrl_config_s2;
  input wire ctrl_late_s2;
  input wire [PHW-1:0] ctrl_phase;
  input wire ctrl_valid;
  input wire ctrl_valid_seen;
  input wire ctrl_done_ev;
  input wire [RWW-1:0] run_words;
  input wire [CW-1:0] run_t0;

  input wire [SCW-1:0] det_scale;
  input wire [TAUW-1:0] det_peak_index;
  input wire [PWR-1:0] det_peak_power;
  input wire [PWR-1:0] det_noise;
  input wire [THW-1:0] det_thresh;
  input wire det_not_found;
  input wire det_edge_at_start;
  input wire [TAUW-1:0] det_edge_index;
  input wire [PWR-1:0] det_edge_power;
  input wire [PWR-1:0] det_before_power;
  input wire [FW-1:0] stamp_frac;
  input wire [TSW-1:0] stamp_ts;

  output wire host_rd_en;
  output wire [ABW-1:0] host_rd_addr;
  input wire [HW-1:0] host_rd_data;

  // ---------------------------------------------------------------------------
  // Timebase
  // ---------------------------------------------------------------------------
  wire [CW-1:0] regs_count;
  wire regs_trig;

  hce_regs_timebase u_timebase (
      .clk           (clk),
      .rst_n         (rst_n),
      .trigger       (trigger),
      .regs_count    (regs_count),
      .regs_trig     (regs_trig),
      .regs_trig_time(regs_trig_time)
  );

  // The count of the acceptance clock k, 4k, during clock k, and the trigger
  // capture as an event of clock t + 1 at the decision stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_count_s0 <= {CW{1'b0}};
      regs_trig_ev  <= 1'b0;
    end else begin
      regs_count_s0 <= regs_count;
      regs_trig_ev  <= regs_trig;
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
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AW-1:0] rd_addr_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire b_push;
  reg [1:0] b_resp;
  wire r_push;
  wire [DW-1:0] r_data;
  wire [1:0] r_resp;

  // The CIR window takes the top address bit, and its reads keep the fixed
  // latency, so the one-at-a-time read path is off.
  hce_regs_axi #(
      .RAM_READS(0)
  ) u_axi (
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
      .ram_done     (1'b0)
  );

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  function [4:0] reg_select;
    input [AW-1:0] addr;
    begin
      case (addr)
        HCE_CIR_REG_ID:         reg_select = SEL_ID;
        HCE_CIR_REG_LEADS:      reg_select = SEL_LEADS;
        HCE_CIR_REG_DONE_FIXED: reg_select = SEL_DONE_FIXED;
        HCE_CIR_REG_CTRL:       reg_select = SEL_CTRL;
        HCE_CIR_REG_STATE:      reg_select = SEL_STATE;
        HCE_CIR_REG_STATUS:     reg_select = SEL_STATUS;
        HCE_CIR_REG_IRQ_EN:     reg_select = SEL_IRQ_EN;
        HCE_CIR_REG_COUNT_LO:   reg_select = SEL_COUNT_LO;
        HCE_CIR_REG_COUNT_HI:   reg_select = SEL_COUNT_HI;
        HCE_CIR_REG_TRIG_LO:    reg_select = SEL_TRIG_LO;
        HCE_CIR_REG_TRIG_HI:    reg_select = SEL_TRIG_HI;
        HCE_CIR_REG_CODE_LEN:   reg_select = SEL_CODE_LEN;
        HCE_CIR_REG_SPACING:    reg_select = SEL_SPACING;
        HCE_CIR_REG_SYMBOLS:    reg_select = SEL_SYMBOLS;
        HCE_CIR_REG_NOISE_WIN:  reg_select = SEL_NOISE_WIN;
        HCE_CIR_REG_SEARCH:     reg_select = SEL_SEARCH;
        HCE_CIR_REG_THRESH:     reg_select = SEL_THRESH;
        HCE_CIR_REG_START_LO:   reg_select = SEL_START_LO;
        HCE_CIR_REG_START_HI:   reg_select = SEL_START_HI;
        default:                reg_select = SEL_NONE;
      endcase
      if (addr[AW-1:5] == HCE_CIR_REG_CODE0[AW-1:5]) begin
        reg_select = SEL_CODE;
      end
      if ((addr[AW-1:7] == HCE_CIR_REG_RESULT[AW-1:7]) && (addr[6:2] < RESULTS)) begin
        reg_select = SEL_RESULT;
      end
      if (addr[AW-1:0] >= HCE_CIR_WINDOW_BASE) begin
        reg_select = SEL_WINDOW;
      end
    end
  endfunction

  function config_select;
    input [4:0] select;
    begin
      config_select = (select >= SEL_CODE_LEN) && (select <= SEL_CODE);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Write decode and configuration, clock k
  // ---------------------------------------------------------------------------
  // Configuration registers take a write in its acceptance clock, so the
  // start check of the next request sees it. Every other write acts at the
  // decision stage in clock k + 2, in order with the events of clock k.
  wire [4:0] wr_select = reg_select(wr_addr_s0);
  wire wr_strb_bad = (wr_strb_s0 != 4'hF);
  wire wr_config = config_select(wr_select);
  wire wr_writable = wr_config || (wr_select == SEL_CTRL) || (wr_select == SEL_STATUS) ||
      (wr_select == SEL_IRQ_EN);
  wire wr_refused = wr_strb_bad | ~wr_writable;
  wire wr_do = wr_valid_s0 & ~wr_refused;
  wire wr_ctrl = wr_do & (wr_select == SEL_CTRL);
  wire [2:0] wr_code_index = wr_addr_s0[4:2];

  assign regs_abort_s0 = wr_ctrl & wr_data_s0[HCE_CIR_CTRL_ABORT];
  assign regs_start_s0 = wr_ctrl & ~wr_data_s0[HCE_CIR_CTRL_ABORT] &
      (wr_data_s0[1:0] != HCE_CIR_START_NONE);
  assign regs_mode_s0 = wr_data_s0[1:0];

  integer code_reg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_k          <= HCE_CIR_RESET_K;
      regs_s          <= HCE_CIR_RESET_S;
      regs_n          <= HCE_CIR_RESET_N;
      regs_ns         <= {NSW{1'b0}};
      regs_nl         <= {NLW{1'b0}};
      regs_w          <= HCE_CIR_RESET_W;
      regs_nf         <= HCE_CIR_RESET_NF;
      regs_pf         <= HCE_CIR_RESET_PF;
      regs_start_time <= {CW{1'b0}};
      regs_code       <= {CODEW{1'b0}};
    end else if (wr_do) begin
      case (wr_select)
        SEL_CODE_LEN: regs_k <= wr_data_s0[KW-1:0];
        SEL_SPACING: regs_s <= wr_data_s0[SW-1:0];
        SEL_SYMBOLS: regs_n <= wr_data_s0[NW-1:0];
        SEL_NOISE_WIN: begin
          regs_ns <= wr_data_s0[NSW-1:0];
          regs_nl <= wr_data_s0[16+:NLW];
        end
        SEL_SEARCH: regs_w <= wr_data_s0[WW-1:0];
        SEL_THRESH: begin
          regs_nf <= wr_data_s0[NFW-1:0];
          regs_pf <= wr_data_s0[16+:PFW];
        end
        SEL_START_LO: regs_start_time[DW-1:0] <= wr_data_s0;
        SEL_START_HI: regs_start_time[CW-1:DW] <= wr_data_s0;
        SEL_CODE: begin
          for (code_reg = 0; code_reg < HCE_CIR_CODE_REGS - 1; code_reg = code_reg + 1) begin
            if (wr_code_index == code_reg[2:0]) begin
              regs_code[code_reg*DW+:DW] <= wr_data_s0;
            end
          end
          if (wr_code_index == CODE_LAST) begin
            regs_code[CODEW-1-:CODE_TOP] <= wr_data_s0[CODE_TOP-1:0];
          end
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Write pipeline, clocks k + 1 to k + 3
  // ---------------------------------------------------------------------------
  reg [2:1] wp_valid_q;
  reg [2:1] wp_refused_q;
  reg [2:1] wp_status_q;
  reg [2:1] wp_irq_en_q;
  reg [STW-1:0] wp_data_q[1:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_valid_q <= 2'b00;
    end else begin
      wp_valid_q <= {wp_valid_q[1], wr_valid_s0};
    end
  end

  always @(posedge clk) begin
    wp_refused_q <= {wp_refused_q[1], wr_refused};
    wp_status_q  <= {wp_status_q[1], wr_select == SEL_STATUS};
    wp_irq_en_q  <= {wp_irq_en_q[1], wr_select == SEL_IRQ_EN};
    wp_data_q[1] <= wr_data_s0[STW-1:0];
    wp_data_q[2] <= wp_data_q[1];
  end

  wire write_s2 = wp_valid_q[2] & ~wp_refused_q[2];
  wire [STW-1:0] clear_s2 = (write_s2 && wp_status_q[2]) ? wp_data_q[2] : {STW{1'b0}};

  reg [STW-1:0] flags_s2;
  always @(*) begin
    flags_s2 = {STW{1'b0}};
    flags_s2[HCE_CIR_ST_BUSY] = ctrl_busy_s2;
    flags_s2[HCE_CIR_ST_CONFIG] = ctrl_config_s2;
    flags_s2[HCE_CIR_ST_LATE] = ctrl_late_s2;
  end

  reg b_valid_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_s3 <= 1'b0;
    end else begin
      b_valid_s3 <= wp_valid_q[2];
    end
  end

  always @(posedge clk) begin
    b_resp <= (wp_refused_q[2] | (|flags_s2)) ? RESP_SLVERR : RESP_OKAY;
  end

  assign b_push = b_valid_s3;

  // ---------------------------------------------------------------------------
  // Status and interrupt
  // ---------------------------------------------------------------------------
  reg [STW-1:0] event_set;
  always @(*) begin
    event_set = {STW{1'b0}};
    event_set[HCE_CIR_ST_DONE] = ctrl_done_ev;
    event_set[HCE_CIR_ST_TRIG] = regs_trig_ev;
  end

  reg [STW-1:0] status_q;
  reg [STW-1:0] irq_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= {STW{1'b0}};
      irq_en_q <= {STW{1'b0}};
      irq      <= 1'b0;
    end else begin
      status_q <= ((status_q | event_set) & ~clear_s2) | flags_s2;
      if (write_s2 && wp_irq_en_q[2]) begin
        irq_en_q <= wp_data_q[2];
      end
      irq <= |(status_q & irq_en_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  reg result_not_found_q;
  reg result_at_start_q;
  reg [SCW-1:0] result_scale_q;
  reg [CW-1:0] result_t0_q;
  reg [TAUW-1:0] result_peak_index_q;
  reg [PWR-1:0] result_peak_q;
  reg [PWR-1:0] result_noise_q;
  reg [THW-1:0] result_thresh_q;
  reg [TAUW-1:0] result_edge_index_q;
  reg [PWR-1:0] result_edge_power_q;
  reg [PWR-1:0] result_before_q;
  reg [FW-1:0] result_frac_q;
  reg [TSW-1:0] result_ts_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_not_found_q  <= 1'b0;
      result_at_start_q   <= 1'b0;
      result_scale_q      <= {SCW{1'b0}};
      result_t0_q         <= {CW{1'b0}};
      result_peak_index_q <= {TAUW{1'b0}};
      result_peak_q       <= {PWR{1'b0}};
      result_noise_q      <= {PWR{1'b0}};
      result_thresh_q     <= {THW{1'b0}};
      result_edge_index_q <= {TAUW{1'b0}};
      result_edge_power_q <= {PWR{1'b0}};
      result_before_q     <= {PWR{1'b0}};
      result_frac_q       <= {FW{1'b0}};
      result_ts_q         <= {TSW{1'b0}};
    end else if (ctrl_done_ev) begin
      result_not_found_q  <= det_not_found;
      result_at_start_q   <= det_edge_at_start;
      result_scale_q      <= det_scale;
      result_t0_q         <= run_t0;
      result_peak_index_q <= det_peak_index;
      result_peak_q       <= det_peak_power;
      result_noise_q      <= det_noise;
      result_thresh_q     <= det_thresh;
      result_edge_index_q <= det_edge_index;
      result_edge_power_q <= det_edge_power;
      result_before_q     <= det_before_power;
      result_frac_q       <= stamp_frac;
      result_ts_q         <= stamp_ts;
    end
  end

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------
  // Configuration, constants, COUNT and TRIG are read in clock k + 1, after
  // the write of clock k. Status, phase, interrupt enable and results are
  // read in clock k + 3, after the decision stage. A window read is issued to the
  // CIR memory in clock k + 2 and its data returns in clock k + 4, when
  // every read leaves.
  reg [4:1] rp_valid_q;
  reg [4:0] rp_select_q[1:4];
  reg [AW-1:2] rp_addr_q[1:4];
  reg [CW-1:0] rp_count_q;
  reg [DW-1:0] rp_data_q[2:4];
  reg [DW-1:0] count_shadow_q;
  reg rp_window_bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_valid_q     <= 4'b0000;
      count_shadow_q <= {DW{1'b0}};
    end else begin
      rp_valid_q <= {rp_valid_q[3:1], rd_valid_s0};
      if (rp_valid_q[1] && rp_select_q[1] == SEL_COUNT_LO) begin
        count_shadow_q <= rp_count_q[CW-1:DW];
      end
    end
  end

  wire [2:0] rd_code_index_s1 = rp_addr_q[1][4:2];
  wire [HCE_CIR_CODE_REGS*DW-1:0] code_words = {
    {(HCE_CIR_CODE_REGS * DW - CODEW) {1'b0}}, regs_code
  };

  reg [DW-1:0] rd_value_s1;
  always @(*) begin
    rd_value_s1 = {DW{1'b0}};
    case (rp_select_q[1])
      SEL_ID:         rd_value_s1 = HCE_CIR_ID_VALUE;
      SEL_LEADS:      rd_value_s1 = LEADS_VALUE;
      SEL_DONE_FIXED: rd_value_s1 = DONE_FIXED_VALUE;
      SEL_COUNT_LO:   rd_value_s1 = rp_count_q[DW-1:0];
      SEL_COUNT_HI:   rd_value_s1 = count_shadow_q;
      SEL_TRIG_LO:    rd_value_s1 = regs_trig_time[DW-1:0];
      SEL_TRIG_HI:    rd_value_s1 = regs_trig_time[CW-1:DW];
      SEL_CODE_LEN:   rd_value_s1[KW-1:0] = regs_k;
      SEL_SPACING:    rd_value_s1[SW-1:0] = regs_s;
      SEL_SYMBOLS:    rd_value_s1[NW-1:0] = regs_n;
      SEL_NOISE_WIN: begin
        rd_value_s1[NSW-1:0] = regs_ns;
        rd_value_s1[16+:NLW] = regs_nl;
      end
      SEL_SEARCH:     rd_value_s1[WW-1:0] = regs_w;
      SEL_THRESH: begin
        rd_value_s1[NFW-1:0] = regs_nf;
        rd_value_s1[16+:PFW] = regs_pf;
      end
      SEL_START_LO:   rd_value_s1 = regs_start_time[DW-1:0];
      SEL_START_HI:   rd_value_s1 = regs_start_time[CW-1:DW];
      SEL_CODE:       rd_value_s1 = code_words[rd_code_index_s1*DW+:DW];
      default:        rd_value_s1 = {DW{1'b0}};
    endcase
  end

  // Result registers in address order, padded to a power of two
  wire [RESULT_SLOTS*DW-1:0] result_words = {
    {((RESULT_SLOTS - RESULTS) * DW) {1'b0}},
    result_ts_q[TSW-1:FW+DW],
    result_ts_q[FW+:DW],
    {16'd0, result_ts_q[FW-1:0]},
    {16'd0, result_frac_q},
    {{(2 * DW - PWR) {1'b0}}, result_before_q},
    {{(2 * DW - PWR) {1'b0}}, result_edge_power_q},
    {{(DW - TAUW) {1'b0}}, result_edge_index_q},
    {{(2 * DW - THW) {1'b0}}, result_thresh_q},
    {{(2 * DW - PWR) {1'b0}}, result_noise_q},
    {{(2 * DW - PWR) {1'b0}}, result_peak_q},
    {{(DW - TAUW) {1'b0}}, result_peak_index_q},
    result_t0_q,
    {{(DW - SCW) {1'b0}}, result_scale_q},
    {29'd0, result_at_start_q, result_not_found_q, ctrl_valid}
  };

  wire [4:0] rd_result_index_s3 = rp_addr_q[3][6:2];

  reg [DW-1:0] rd_value_s3;
  always @(*) begin
    rd_value_s3 = rp_data_q[3];
    case (rp_select_q[3])
      SEL_STATE: begin
        rd_value_s3 = {DW{1'b0}};
        rd_value_s3[PHW-1:0] = ctrl_phase;
        rd_value_s3[HCE_CIR_STATE_VALID] = ctrl_valid;
      end
      SEL_STATUS: rd_value_s3 = {{(DW - STW) {1'b0}}, status_q};
      SEL_IRQ_EN: rd_value_s3 = {{(DW - STW) {1'b0}}, irq_en_q};
      SEL_RESULT: rd_value_s3 = result_words[rd_result_index_s3*DW+:DW];
      default: ;
    endcase
  end

  // Window reads, issued only while a result is valid after the events of
  // clock k, so they never meet a detector read
  wire [RWW-1:0] rd_word_s3 = {1'b0, rp_addr_q[3][AW-2:5]};

  assign host_rd_en   = rp_valid_q[2] & (rp_select_q[2] == SEL_WINDOW) & ctrl_valid_seen;
  assign host_rd_addr = rp_addr_q[2][AW-2:5];

  always @(posedge clk) begin
    rp_select_q[1]  <= reg_select({rd_addr_s0[AW-1:2], 2'b00});
    rp_select_q[2]  <= rp_select_q[1];
    rp_select_q[3]  <= rp_select_q[2];
    rp_select_q[4]  <= rp_select_q[3];
    rp_addr_q[1]    <= rd_addr_s0[AW-1:2];
    rp_addr_q[2]    <= rp_addr_q[1];
    rp_addr_q[3]    <= rp_addr_q[2];
    rp_addr_q[4]    <= rp_addr_q[3];
    rp_count_q      <= regs_count_s0;
    rp_data_q[2]    <= rd_value_s1;
    rp_data_q[3]    <= rp_data_q[2];
    rp_data_q[4]    <= rd_value_s3;
    rp_window_bad_q <= ~ctrl_valid | (rd_word_s3 >= run_words);
  end

  // ---------------------------------------------------------------------------
  // Read response, clock k + 4
  // ---------------------------------------------------------------------------
  wire window_s4 = (rp_select_q[4] == SEL_WINDOW);
  wire [2:0] window_part_s4 = rp_addr_q[4][4:2];
  wire [DW-1:0] window_data_s4 = host_rd_data[window_part_s4*DW+:DW];

  reg window_error_s4;
  always @(posedge clk) begin
    window_error_s4 <= ~ctrl_valid;
  end

  assign r_push = rp_valid_q[4];
  assign r_data = window_s4 ? (rp_window_bad_q ? {DW{1'b0}} : window_data_s4) : rp_data_q[4];
  assign r_resp = (window_s4 ? window_error_s4 : (rp_select_q[4] == SEL_NONE)) ? RESP_SLVERR :
      RESP_OKAY;

endmodule
