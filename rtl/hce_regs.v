// ============================================================================
// hce_regs.v  AXI4-Lite slave, register file and status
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
    seq_ev_busy,
    seq_ev_prog_err,
    seq_ev_underrun,
    seq_ev_commit,
    seq_ev_bank0_free,
    seq_ev_bank1_free,
    seq_ev_play_end,
    host_req,
    host_we,
    host_addr,
    host_wdata,
    host_count,
    host_ack,
    host_rdata,
    host_err
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_regmap.vh"
  `include "hce_farrow_coef.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter [3:0] BUILD = HCE_BUILD_DUPLEX;
  parameter [127:0] SEED_RESET_0 = 128'd0;
  parameter [127:0] SEED_RESET_1 = 128'd0;

  localparam AW = HCE_ADDR_WIDTH;
  localparam DW = HCE_DATA_WIDTH;
  localparam CW = HCE_COUNT_WIDTH;
  localparam SW = HCE_STATUS_WIDTH;
  localparam NOISE_WIDTH = 20;
  localparam SEED_WIDTH = 128;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // ---------------------------------------------------------------------------
  // Register selects
  // ---------------------------------------------------------------------------
  localparam [4:0] SEL_NONE = 5'd0;
  localparam [4:0] SEL_ID = 5'd1;
  localparam [4:0] SEL_CONFIG = 5'd2;
  localparam [4:0] SEL_LATENCY = 5'd3;
  localparam [4:0] SEL_COMMIT_LEAD = 5'd4;
  localparam [4:0] SEL_S_MIN = 5'd5;
  localparam [4:0] SEL_STATUS = 5'd6;
  localparam [4:0] SEL_IRQ_EN = 5'd7;
  localparam [4:0] SEL_CLAMP = 5'd8;
  localparam [4:0] SEL_COUNT_LO = 5'd9;
  localparam [4:0] SEL_COUNT_HI = 5'd10;
  localparam [4:0] SEL_TRIG_LO = 5'd11;
  localparam [4:0] SEL_TRIG_HI = 5'd12;
  localparam [4:0] SEL_OUT_CTRL = 5'd13;
  localparam [4:0] SEL_ATTEN = 5'd14;
  localparam [4:0] SEL_NOISE_LEVEL = 5'd15;
  localparam [4:0] SEL_NOISE_CTRL = 5'd16;
  localparam [4:0] SEL_SEED0 = 5'd17;
  localparam [4:0] SEL_SEED1 = 5'd18;
  localparam [4:0] SEL_SEED2 = 5'd19;
  localparam [4:0] SEL_SEED3 = 5'd20;
  localparam [4:0] SEL_SAT_I = 5'd21;
  localparam [4:0] SEL_SAT_Q = 5'd22;
  localparam [4:0] SEL_SAT_CLEAR = 5'd23;

  // ---------------------------------------------------------------------------
  // Channel states
  // ---------------------------------------------------------------------------
  localparam [2:0] WR_IDLE = 3'd0;
  localparam [2:0] WR_EXEC = 3'd1;
  localparam [2:0] WR_HOST_WAIT = 3'd2;
  localparam [2:0] WR_HOST_BUSY = 3'd3;
  localparam [2:0] WR_RESP = 3'd4;

  localparam [2:0] RD_IDLE = 3'd0;
  localparam [2:0] RD_SNAP = 3'd1;
  localparam [2:0] RD_WAIT_WR = 3'd2;
  localparam [2:0] RD_HOST_WAIT = 3'd3;
  localparam [2:0] RD_HOST_BUSY = 3'd4;
  localparam [2:0] RD_RESP = 3'd5;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] s_axi_awaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] s_axi_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [DW-1:0] s_axi_wdata;
  input wire [3:0] s_axi_wstrb;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  output reg [1:0] s_axi_bresp;
  output reg s_axi_bvalid;
  input wire s_axi_bready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] s_axi_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] s_axi_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  output reg [DW-1:0] s_axi_rdata;
  output reg [1:0] s_axi_rresp;
  output reg s_axi_rvalid;
  input wire s_axi_rready;

  input wire trigger;
  output reg irq;

  output wire [CW-1:0] regs_count;
  output wire regs_trig;
  output wire [CW-1:0] regs_trig_time;
  output reg [HCE_OUTPUTS*HCE_ATT_WIDTH-1:0] regs_att;
  output reg [HCE_OUTPUTS-1:0] regs_format;
  output reg [HCE_OUTPUTS*NOISE_WIDTH-1:0] regs_noise_level;
  output reg [HCE_OUTPUTS-1:0] regs_noise_reseed;
  output reg [HCE_OUTPUTS*SEED_WIDTH-1:0] regs_seed;
  output reg [HCE_OUTPUTS-1:0] regs_sat_clear;

  input wire [HCE_TAPS-1:0] tc_clamp_ev;
  input wire [HCE_OUTPUTS-1:0] comb_sat_ev;
  input wire [HCE_OUTPUTS*HCE_SAT_COUNT_WIDTH-1:0] comb_sat_i;
  input wire [HCE_OUTPUTS*HCE_SAT_COUNT_WIDTH-1:0] comb_sat_q;
  input wire seq_ev_late;
  input wire seq_ev_busy;
  input wire seq_ev_prog_err;
  input wire seq_ev_underrun;
  input wire seq_ev_commit;
  input wire seq_ev_bank0_free;
  input wire seq_ev_bank1_free;
  input wire seq_ev_play_end;

  output reg host_req;
  output reg host_we;
  output reg [AW-1:0] host_addr;
  output reg [DW-1:0] host_wdata;
  output reg [CW-1:0] host_count;
  input wire host_ack;
  input wire [DW-1:0] host_rdata;
  input wire host_err;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  function [4:0] reg_select;
    input [AW-1:2] word_addr;
    reg [AW-1:0] word;
    begin
      word = {word_addr, 2'b00};
      reg_select = SEL_NONE;
      case (word)
        HCE_REG_ID:          reg_select = SEL_ID;
        HCE_REG_CONFIG:      reg_select = SEL_CONFIG;
        HCE_REG_LATENCY:     reg_select = SEL_LATENCY;
        HCE_REG_COMMIT_LEAD: reg_select = SEL_COMMIT_LEAD;
        HCE_REG_S_MIN:       reg_select = SEL_S_MIN;
        HCE_REG_STATUS:      reg_select = SEL_STATUS;
        HCE_REG_IRQ_EN:      reg_select = SEL_IRQ_EN;
        HCE_REG_CLAMP:       reg_select = SEL_CLAMP;
        HCE_REG_COUNT_LO:    reg_select = SEL_COUNT_LO;
        HCE_REG_COUNT_HI:    reg_select = SEL_COUNT_HI;
        HCE_REG_TRIG_LO:     reg_select = SEL_TRIG_LO;
        HCE_REG_TRIG_HI:     reg_select = SEL_TRIG_HI;
        default:             reg_select = SEL_NONE;
      endcase
      if (word[AW-1:7] == HCE_REG_OUT_BASE[AW-1:7]) begin
        case (word[5:0])
          HCE_OUT_CTRL:        reg_select = SEL_OUT_CTRL;
          HCE_OUT_ATTEN:       reg_select = SEL_ATTEN;
          HCE_OUT_NOISE_LEVEL: reg_select = SEL_NOISE_LEVEL;
          HCE_OUT_NOISE_CTRL:  reg_select = SEL_NOISE_CTRL;
          HCE_OUT_SEED0:       reg_select = SEL_SEED0;
          HCE_OUT_SEED1:       reg_select = SEL_SEED1;
          HCE_OUT_SEED2:       reg_select = SEL_SEED2;
          HCE_OUT_SEED3:       reg_select = SEL_SEED3;
          HCE_OUT_SAT_I:       reg_select = SEL_SAT_I;
          HCE_OUT_SAT_Q:       reg_select = SEL_SAT_Q;
          HCE_OUT_SAT_CLEAR:   reg_select = SEL_SAT_CLEAR;
          default:             reg_select = SEL_NONE;
        endcase
      end
    end
  endfunction

  // Commit and playback registers, staging set and scenario RAM
  function host_space;
    input [AW-1:2] word_addr;
    reg [AW-1:0] addr;
    begin
      addr = {word_addr, 2'b00};
      host_space = (addr[AW-1:4] == HCE_REG_COMMIT_LO[AW-1:4]) ||
          ((addr[AW-1:5] == HCE_REG_PLAY_CTRL[AW-1:5]) && (addr[4:2] < 3'd6)) ||
          ((addr[AW-1:10] == HCE_REG_STAGE_BASE[AW-1:10]) &&
           (addr[9:8] != 2'b11)) ||
          addr[AW-1];
    end
  endfunction

  // A nonzero level below 2.0 is mantissa * 2^(exponent - 12) < 2
  // Nonzero levels below 3.0 LSB rms, compared as mantissa * 2^exponent
  // against 3.0 * 2^12
  function noise_refused;
    input [NOISE_WIDTH-1:0] level;
    reg [15:0] mantissa;
    reg [ 3:0] exponent;
    reg [30:0] scaled;
    begin
      mantissa = level[15:0];
      exponent = level[19:16];
      scaled = {15'd0, mantissa} << exponent;
      noise_refused = (mantissa != 16'd0) && (scaled < 31'd12288);
    end
  endfunction

  function writable_select;
    input [4:0] select;
    begin
      writable_select = (select == SEL_STATUS) || (select == SEL_IRQ_EN) ||
          (select == SEL_CLAMP) || (select == SEL_OUT_CTRL) || (select == SEL_ATTEN) ||
          (select == SEL_NOISE_LEVEL) || (select == SEL_NOISE_CTRL) ||
          (select == SEL_SEED0) || (select == SEL_SEED1) || (select == SEL_SEED2) ||
          (select == SEL_SEED3) || (select == SEL_SAT_CLEAR);
    end
  endfunction

  // Registers that change without a write
  function volatile_select;
    input [4:0] select;
    begin
      volatile_select = (select == SEL_STATUS) || (select == SEL_CLAMP) ||
          (select == SEL_COUNT_LO) || (select == SEL_COUNT_HI) ||
          (select == SEL_TRIG_LO) || (select == SEL_TRIG_HI) ||
          (select == SEL_SAT_I) || (select == SEL_SAT_Q);
    end
  endfunction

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

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  reg [SW-1:0] status_q;
  reg [SW-1:0] irq_en_q;
  reg [HCE_TAPS-1:0] clamp_q;
  reg [DW-1:0] count_shadow_q;
  reg [HCE_OUTPUTS-1:0] format_q;
  reg [HCE_OUTPUTS*HCE_ATT_WIDTH-1:0] att_q;
  reg [HCE_OUTPUTS*NOISE_WIDTH-1:0] noise_level_q;
  reg [HCE_OUTPUTS*SEED_WIDTH-1:0] seed_q;
  reg [HCE_OUTPUTS-1:0] reseed_q;
  reg [HCE_OUTPUTS-1:0] sat_clear_q;

  localparam [7:0] TAP_COUNT = HCE_TAPS;
  localparam [7:0] WINDOW_LENGTH = FARROW_TAPS[7:0];
  localparam [7:0] ORDER = FARROW_ORDER[7:0];
  wire [DW-1:0] config_value = {ORDER, WINDOW_LENGTH, TAP_COUNT, 4'd0, BUILD};

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------
  reg [2:0] wr_state_q;
  reg [2:0] wr_state_nxt;
  reg aw_held_q;
  reg w_held_q;
  reg [AW-1:0] wr_addr_q;
  reg [DW-1:0] wr_data_q;
  reg [3:0] wr_strb_q;
  reg [CW-1:0] wr_count_q;

  assign s_axi_awready = rst_n & (wr_state_q == WR_IDLE) & ~aw_held_q;
  assign s_axi_wready  = rst_n & (wr_state_q == WR_IDLE) & ~w_held_q;

  wire aw_hs = s_axi_awvalid & s_axi_awready;
  wire w_hs = s_axi_wvalid & s_axi_wready;
  wire wr_accept = (aw_held_q | aw_hs) & (w_held_q | w_hs);
  wire [AW-1:2] wr_addr_in = aw_held_q ? wr_addr_q[AW-1:2] : s_axi_awaddr[AW-1:2];
  wire [3:0] wr_strb_in = w_held_q ? wr_strb_q : s_axi_wstrb;
  wire wr_to_host = host_space(wr_addr_in) & (wr_strb_in == 4'hF);

  // Local write, performed at the edge that leaves WR_EXEC
  wire [4:0] wr_select = reg_select(wr_addr_q[AW-1:2]);
  wire wr_output = wr_addr_q[6];
  wire wr_strb_bad = (wr_strb_q != 4'hF);
  wire wr_exec = (wr_state_q == WR_EXEC);

  wire wr_noise_refused = (wr_select == SEL_NOISE_LEVEL) && noise_refused(
      wr_data_q[NOISE_WIDTH-1:0]
  );
  wire wr_refused = wr_strb_bad | ~writable_select(wr_select) | wr_noise_refused;
  wire wr_prog_err = ~wr_strb_bad & wr_noise_refused;

  wire wr_do = wr_exec & ~wr_refused;
  wire [SW-1:0] wr_status_clr = (wr_do && wr_select == SEL_STATUS) ? wr_data_q[SW-1:0] : {SW{1'b0}};
  wire [HCE_TAPS-1:0] wr_clamp_clr = (wr_do && wr_select == SEL_CLAMP) ?
      wr_data_q[HCE_TAPS-1:0] : {HCE_TAPS{1'b0}};
  wire [SW-1:0] wr_status_set = (wr_exec && wr_prog_err) ? (1 << HCE_ST_PROG_ERR) : {SW{1'b0}};

  // The flags of a host write arrive with its acknowledge
  wire [SW-1:0] host_status_set = {{(SW - 3) {1'b0}}, seq_ev_prog_err, seq_ev_busy, seq_ev_late};

  // ---------------------------------------------------------------------------
  // Host port arbitration
  // ---------------------------------------------------------------------------
  // A read accepted while a write is still unperformed waits for it, so the
  // read that is not blocked is always the older of the two.
  reg [2:0] rd_state_q;
  reg rd_blocked_q;

  wire wr_unperformed = (wr_state_q == WR_EXEC) || (wr_state_q == WR_HOST_WAIT) ||
      (wr_state_q == WR_HOST_BUSY);
  wire rd_block_now = rd_blocked_q & wr_unperformed;
  wire port_free = (wr_state_q != WR_HOST_BUSY) && (rd_state_q != RD_HOST_BUSY);
  wire rd_wants = (rd_state_q == RD_HOST_WAIT) & ~rd_block_now;
  wire wr_wants = (wr_state_q == WR_HOST_WAIT);
  wire rd_grant = port_free & rd_wants;
  wire wr_grant = port_free & wr_wants & ~rd_wants;

  always @(*) begin
    wr_state_nxt = wr_state_q;
    case (wr_state_q)
      WR_IDLE: begin
        if (wr_accept) begin
          wr_state_nxt = wr_to_host ? WR_HOST_WAIT : WR_EXEC;
        end
      end
      WR_EXEC: wr_state_nxt = WR_RESP;
      WR_HOST_WAIT: begin
        if (wr_grant) begin
          wr_state_nxt = WR_HOST_BUSY;
        end
      end
      WR_HOST_BUSY: begin
        if (host_ack) begin
          wr_state_nxt = WR_RESP;
        end
      end
      WR_RESP: begin
        if (s_axi_bready) begin
          wr_state_nxt = WR_IDLE;
        end
      end
      default: wr_state_nxt = WR_IDLE;
    endcase
  end

  // Write effects as seen by a read that waited for the write
  reg [SW-1:0] fx_status_set_q;
  reg [SW-1:0] fx_status_clr_q;
  reg [HCE_TAPS-1:0] fx_clamp_clr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state_q      <= WR_IDLE;
      aw_held_q       <= 1'b0;
      w_held_q        <= 1'b0;
      s_axi_bvalid    <= 1'b0;
      s_axi_bresp     <= RESP_OKAY;
      fx_status_set_q <= {SW{1'b0}};
      fx_status_clr_q <= {SW{1'b0}};
      fx_clamp_clr_q  <= {HCE_TAPS{1'b0}};
    end else begin
      wr_state_q <= wr_state_nxt;

      if (wr_state_q == WR_IDLE) begin
        aw_held_q <= (aw_held_q | aw_hs) & ~wr_accept;
        w_held_q  <= (w_held_q | w_hs) & ~wr_accept;
      end

      if (wr_exec) begin
        s_axi_bvalid    <= 1'b1;
        s_axi_bresp     <= wr_refused ? RESP_SLVERR : RESP_OKAY;
        fx_status_set_q <= wr_status_set;
        fx_status_clr_q <= wr_status_clr;
        fx_clamp_clr_q  <= wr_clamp_clr;
      end else if (wr_state_q == WR_HOST_BUSY && host_ack) begin
        s_axi_bvalid    <= 1'b1;
        s_axi_bresp     <= host_err ? RESP_SLVERR : RESP_OKAY;
        fx_status_set_q <= host_status_set;
        fx_status_clr_q <= {SW{1'b0}};
        fx_clamp_clr_q  <= {HCE_TAPS{1'b0}};
      end else if (s_axi_bvalid && s_axi_bready) begin
        s_axi_bvalid <= 1'b0;
      end
    end
  end

  // Payload and acceptance count, no reset needed
  always @(posedge clk) begin
    if (aw_hs) begin
      wr_addr_q <= {s_axi_awaddr[AW-1:2], 2'b00};
    end
    if (w_hs) begin
      wr_data_q <= s_axi_wdata;
      wr_strb_q <= s_axi_wstrb;
    end
    if (wr_state_q == WR_IDLE && wr_accept) begin
      wr_count_q <= regs_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  reg [AW-1:0] rd_addr_q;
  reg [CW-1:0] rd_count_q;
  reg [DW-1:0] rd_snap_q;

  assign s_axi_arready = rst_n & (rd_state_q == RD_IDLE);

  wire ar_hs = s_axi_arvalid & s_axi_arready;
  wire [4:0] rd_select = reg_select(rd_addr_q[AW-1:2]);
  wire rd_output = rd_addr_q[6];
  wire rd_none = (rd_select == SEL_NONE);

  reg [DW-1:0] rd_value;
  always @(*) begin
    rd_value = {DW{1'b0}};
    case (rd_select)
      SEL_ID: rd_value = HCE_ID_VALUE;
      SEL_CONFIG: rd_value = config_value;
      SEL_LATENCY: rd_value = HCE_LATENCY;
      SEL_COMMIT_LEAD: rd_value = HCE_COMMIT_LEAD;
      SEL_S_MIN: rd_value = HCE_S_MIN;
      SEL_STATUS: rd_value[SW-1:0] = status_q;
      SEL_IRQ_EN: rd_value[SW-1:0] = irq_en_q;
      SEL_CLAMP: rd_value[HCE_TAPS-1:0] = clamp_q;
      SEL_COUNT_LO: rd_value = rd_count_q[DW-1:0];
      SEL_COUNT_HI: rd_value = count_shadow_q;
      SEL_TRIG_LO: rd_value = regs_trig_time[DW-1:0];
      SEL_TRIG_HI: rd_value = regs_trig_time[CW-1:DW];
      SEL_OUT_CTRL: rd_value[0] = format_q[rd_output];
      SEL_ATTEN: rd_value[HCE_ATT_WIDTH-1:0] = att_q[rd_output*HCE_ATT_WIDTH+:HCE_ATT_WIDTH];
      SEL_NOISE_LEVEL:
      rd_value[NOISE_WIDTH-1:0] = noise_level_q[rd_output*NOISE_WIDTH+:NOISE_WIDTH];
      SEL_SEED0: rd_value = seed_q[rd_output*SEED_WIDTH+0*DW+:DW];
      SEL_SEED1: rd_value = seed_q[rd_output*SEED_WIDTH+1*DW+:DW];
      SEL_SEED2: rd_value = seed_q[rd_output*SEED_WIDTH+2*DW+:DW];
      SEL_SEED3: rd_value = seed_q[rd_output*SEED_WIDTH+3*DW+:DW];
      SEL_SAT_I: rd_value = comb_sat_i[rd_output*HCE_SAT_COUNT_WIDTH+:HCE_SAT_COUNT_WIDTH];
      SEL_SAT_Q: rd_value = comb_sat_q[rd_output*HCE_SAT_COUNT_WIDTH+:HCE_SAT_COUNT_WIDTH];
      default: rd_value = {DW{1'b0}};
    endcase
  end

  // A snapshot taken before a same-clock write is corrected by that write
  reg [DW-1:0] rd_patched;
  always @(*) begin
    rd_patched = rd_snap_q;
    if (rd_select == SEL_STATUS) begin
      rd_patched[SW-1:0] = (rd_snap_q[SW-1:0] & ~fx_status_clr_q) | fx_status_set_q;
    end else if (rd_select == SEL_CLAMP) begin
      rd_patched[HCE_TAPS-1:0] = rd_snap_q[HCE_TAPS-1:0] & ~fx_clamp_clr_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state_q     <= RD_IDLE;
      rd_blocked_q   <= 1'b0;
      s_axi_rvalid   <= 1'b0;
      s_axi_rresp    <= RESP_OKAY;
      s_axi_rdata    <= {DW{1'b0}};
      count_shadow_q <= {DW{1'b0}};
    end else begin
      case (rd_state_q)
        RD_IDLE: begin
          if (ar_hs) begin
            rd_state_q <= host_space(s_axi_araddr[AW-1:2]) ? RD_HOST_WAIT : RD_SNAP;
          end
        end
        RD_SNAP: begin
          if (rd_select == SEL_COUNT_LO) begin
            count_shadow_q <= rd_count_q[CW-1:DW];
          end
          if (rd_block_now) begin
            rd_state_q <= RD_WAIT_WR;
          end else begin
            rd_state_q   <= RD_RESP;
            s_axi_rvalid <= 1'b1;
            s_axi_rdata  <= rd_value;
            s_axi_rresp  <= rd_none ? RESP_SLVERR : RESP_OKAY;
          end
        end
        RD_WAIT_WR: begin
          if (!rd_block_now) begin
            rd_state_q   <= RD_RESP;
            s_axi_rvalid <= 1'b1;
            s_axi_rdata  <= volatile_select(rd_select) ? rd_patched : rd_value;
            s_axi_rresp  <= rd_none ? RESP_SLVERR : RESP_OKAY;
          end
        end
        RD_HOST_WAIT: begin
          if (rd_grant) begin
            rd_state_q <= RD_HOST_BUSY;
          end
        end
        RD_HOST_BUSY: begin
          if (host_ack) begin
            rd_state_q   <= RD_RESP;
            s_axi_rvalid <= 1'b1;
            s_axi_rdata  <= host_err ? {DW{1'b0}} : host_rdata;
            s_axi_rresp  <= host_err ? RESP_SLVERR : RESP_OKAY;
          end
        end
        RD_RESP: begin
          if (s_axi_rready) begin
            rd_state_q   <= RD_IDLE;
            s_axi_rvalid <= 1'b0;
          end
        end
        default: rd_state_q <= RD_IDLE;
      endcase

      // Set by a write still unperformed after the acceptance edge, cleared
      // once that write has been performed
      if (ar_hs) begin
        rd_blocked_q <= (wr_state_nxt == WR_EXEC) || (wr_state_nxt == WR_HOST_WAIT) ||
            (wr_state_nxt == WR_HOST_BUSY);
      end else if (!wr_unperformed) begin
        rd_blocked_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_hs) begin
      rd_addr_q  <= {s_axi_araddr[AW-1:2], 2'b00};
      rd_count_q <= regs_count;
    end
    if (rd_state_q == RD_SNAP) begin
      rd_snap_q <= rd_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Host port
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_req   <= 1'b0;
      host_we    <= 1'b0;
      host_addr  <= {AW{1'b0}};
      host_wdata <= {DW{1'b0}};
      host_count <= {CW{1'b0}};
    end else begin
      host_req <= rd_grant | wr_grant;
      if (wr_grant) begin
        host_we    <= 1'b1;
        host_addr  <= wr_addr_q;
        host_wdata <= wr_data_q;
        host_count <= wr_count_q;
      end else if (rd_grant) begin
        host_we    <= 1'b0;
        host_addr  <= rd_addr_q;
        host_wdata <= {DW{1'b0}};
        host_count <= rd_count_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status, clamp and interrupt
  // ---------------------------------------------------------------------------
  reg [SW-1:0] event_set;
  always @(*) begin
    event_set = {SW{1'b0}};
    event_set[HCE_ST_LATE] = seq_ev_late;
    event_set[HCE_ST_BUSY] = seq_ev_busy;
    event_set[HCE_ST_PROG_ERR] = seq_ev_prog_err | (wr_exec & wr_prog_err);
    event_set[HCE_ST_UNDERRUN] = seq_ev_underrun;
    event_set[HCE_ST_CLAMP] = |tc_clamp_ev;
    event_set[HCE_ST_SAT] = |comb_sat_ev;
    event_set[HCE_ST_TRIG] = regs_trig;
    event_set[HCE_ST_COMMIT] = seq_ev_commit;
    event_set[HCE_ST_BANK0_FREE] = seq_ev_bank0_free;
    event_set[HCE_ST_BANK1_FREE] = seq_ev_bank1_free;
    event_set[HCE_ST_PLAY_END] = seq_ev_play_end;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= {SW{1'b0}};
      clamp_q  <= {HCE_TAPS{1'b0}};
      irq_en_q <= {SW{1'b0}};
      irq      <= 1'b0;
    end else begin
      status_q <= (status_q & ~wr_status_clr) | event_set;
      clamp_q  <= (clamp_q & ~wr_clamp_clr) | tc_clamp_ev;
      if (wr_do && wr_select == SEL_IRQ_EN) begin
        irq_en_q <= wr_data_q[SW-1:0];
      end
      irq <= |(status_q & irq_en_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Per-output settings
  // ---------------------------------------------------------------------------
  // The register file takes a write one clock after acceptance and the
  // outputs one clock later, which fixes the setting latency at two clocks.
  integer output_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_q      <= {HCE_OUTPUTS{1'b0}};
      att_q         <= {HCE_OUTPUTS{HCE_ATT_UNITY}};
      noise_level_q <= {(HCE_OUTPUTS * NOISE_WIDTH) {1'b0}};
      seed_q        <= {SEED_RESET_1, SEED_RESET_0};
      reseed_q      <= {HCE_OUTPUTS{1'b0}};
      sat_clear_q   <= {HCE_OUTPUTS{1'b0}};
    end else begin
      reseed_q    <= {HCE_OUTPUTS{1'b0}};
      sat_clear_q <= {HCE_OUTPUTS{1'b0}};
      for (output_index = 0; output_index < HCE_OUTPUTS; output_index = output_index + 1) begin
        if (wr_do && wr_output == output_index[0]) begin
          case (wr_select)
            SEL_OUT_CTRL: format_q[output_index] <= wr_data_q[HCE_OUT_FORMAT_OFFSET];
            SEL_ATTEN:
            att_q[output_index*HCE_ATT_WIDTH+:HCE_ATT_WIDTH] <= wr_data_q[HCE_ATT_WIDTH-1:0];
            SEL_NOISE_LEVEL:
            noise_level_q[output_index*NOISE_WIDTH+:NOISE_WIDTH] <= wr_data_q[NOISE_WIDTH-1:0];
            SEL_NOISE_CTRL: reseed_q[output_index] <= wr_data_q[0];
            SEL_SEED0: seed_q[output_index*SEED_WIDTH+0*DW+:DW] <= wr_data_q;
            SEL_SEED1: seed_q[output_index*SEED_WIDTH+1*DW+:DW] <= wr_data_q;
            SEL_SEED2: seed_q[output_index*SEED_WIDTH+2*DW+:DW] <= wr_data_q;
            SEL_SEED3: seed_q[output_index*SEED_WIDTH+3*DW+:DW] <= wr_data_q;
            SEL_SAT_CLEAR: sat_clear_q[output_index] <= wr_data_q[0];
            default: ;
          endcase
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_format       <= {HCE_OUTPUTS{1'b0}};
      regs_att          <= {HCE_OUTPUTS{HCE_ATT_UNITY}};
      regs_noise_level  <= {(HCE_OUTPUTS * NOISE_WIDTH) {1'b0}};
      regs_seed         <= {SEED_RESET_1, SEED_RESET_0};
      regs_noise_reseed <= {HCE_OUTPUTS{1'b0}};
      regs_sat_clear    <= {HCE_OUTPUTS{1'b0}};
    end else begin
      regs_format       <= format_q;
      regs_att          <= att_q;
      regs_noise_level  <= noise_level_q;
      regs_seed         <= seed_q;
      regs_noise_reseed <= reseed_q;
      regs_sat_clear    <= sat_clear_q;
    end
  end

endmodule
