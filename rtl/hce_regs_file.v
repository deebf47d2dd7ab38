// ============================================================================
// hce_regs_file.v  Register file, status, interrupt and request pipeline
// ============================================================================

module hce_regs_file (
    clk,
    rst_n,
    slot_count,
    wr_valid_s0,
    wr_addr_s0,
    wr_data_s0,
    wr_strb_s0,
    rd_valid_s0,
    rd_addr_s0,
    b_push,
    b_resp,
    r_push,
    r_data,
    r_resp,
    irq,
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
    host_rd_valid,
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
  localparam EVENT_DELAY = 2;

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
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [CW-1:0] slot_count;

  input wire wr_valid_s0;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] wr_addr_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DW-1:0] wr_data_s0;
  input wire [3:0] wr_strb_s0;
  input wire rd_valid_s0;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] rd_addr_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire b_push;
  output wire [1:0] b_resp;
  output wire r_push;
  output wire [DW-1:0] r_data;
  output wire [1:0] r_resp;

  output reg irq;
  input wire regs_trig;
  input wire [CW-1:0] regs_trig_time;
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
  input wire seq_ev_prog_err;
  input wire seq_ev_underrun;
  input wire seq_ev_commit;
  input wire seq_ev_bank0_free;
  input wire seq_ev_bank1_free;
  input wire seq_ev_play_end;

  output wire host_wr_valid;
  output wire host_rd_valid;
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

  // ---------------------------------------------------------------------------
  // Write decode and local perform, clock k
  // ---------------------------------------------------------------------------
  wire [4:0] wr_select = reg_select(wr_addr_s0[AW-1:2]);
  wire wr_host = host_space(wr_addr_s0[AW-1:2]);
  wire wr_output = wr_addr_s0[6];
  wire wr_strb_bad = (wr_strb_s0 != 4'hF);
  wire wr_noise_refused = (wr_select == SEL_NOISE_LEVEL) && noise_refused(
      wr_data_s0[NOISE_WIDTH-1:0]
  );
  wire wr_local_refused = wr_strb_bad | ~wr_host & (~writable_select(wr_select) | wr_noise_refused);
  wire wr_local_prog_err = ~wr_strb_bad & ~wr_host & wr_noise_refused;
  wire wr_do = wr_valid_s0 & ~wr_host & ~wr_local_refused;

  assign host_wr_valid = wr_valid_s0 & wr_host & ~wr_strb_bad;

  wire [SW-1:0] wr_status_clr = (wr_do && wr_select == SEL_STATUS) ? wr_data_s0[SW-1:0] :
      {SW{1'b0}};
  wire [HCE_TAPS-1:0] wr_clamp_clr = (wr_do && wr_select == SEL_CLAMP) ?
      wr_data_s0[HCE_TAPS-1:0] : {HCE_TAPS{1'b0}};

  reg [HCE_OUTPUTS-1:0] format_q;
  reg [HCE_OUTPUTS*HCE_ATT_WIDTH-1:0] att_q;
  reg [HCE_OUTPUTS*NOISE_WIDTH-1:0] noise_level_q;
  reg [HCE_OUTPUTS*SEED_WIDTH-1:0] seed_q;
  reg [HCE_OUTPUTS-1:0] reseed_q;
  reg [HCE_OUTPUTS-1:0] sat_clear_q;
  reg [SW-1:0] irq_en_q;
  integer output_index;

  // The register file takes a write at E(k + 1) and the output units at
  // E(k + 2), which fixes the setting latency of the interface specification.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_q      <= {HCE_OUTPUTS{1'b0}};
      att_q         <= {HCE_OUTPUTS{HCE_ATT_UNITY}};
      noise_level_q <= {(HCE_OUTPUTS * NOISE_WIDTH) {1'b0}};
      seed_q        <= {SEED_RESET_1, SEED_RESET_0};
      reseed_q      <= {HCE_OUTPUTS{1'b0}};
      sat_clear_q   <= {HCE_OUTPUTS{1'b0}};
      irq_en_q      <= {SW{1'b0}};
    end else begin
      reseed_q    <= {HCE_OUTPUTS{1'b0}};
      sat_clear_q <= {HCE_OUTPUTS{1'b0}};
      if (wr_do && wr_select == SEL_IRQ_EN) begin
        irq_en_q <= wr_data_s0[SW-1:0];
      end
      for (output_index = 0; output_index < HCE_OUTPUTS; output_index = output_index + 1) begin
        if (wr_do && wr_output == output_index[0]) begin
          case (wr_select)
            SEL_OUT_CTRL: format_q[output_index] <= wr_data_s0[HCE_OUT_FORMAT_OFFSET];
            SEL_ATTEN:
            att_q[output_index*HCE_ATT_WIDTH+:HCE_ATT_WIDTH] <= wr_data_s0[HCE_ATT_WIDTH-1:0];
            SEL_NOISE_LEVEL:
            noise_level_q[output_index*NOISE_WIDTH+:NOISE_WIDTH] <= wr_data_s0[NOISE_WIDTH-1:0];
            SEL_NOISE_CTRL: reseed_q[output_index] <= wr_data_s0[0];
            SEL_SEED0: seed_q[output_index*SEED_WIDTH+0*DW+:DW] <= wr_data_s0;
            SEL_SEED1: seed_q[output_index*SEED_WIDTH+1*DW+:DW] <= wr_data_s0;
            SEL_SEED2: seed_q[output_index*SEED_WIDTH+2*DW+:DW] <= wr_data_s0;
            SEL_SEED3: seed_q[output_index*SEED_WIDTH+3*DW+:DW] <= wr_data_s0;
            SEL_SAT_CLEAR: sat_clear_q[output_index] <= wr_data_s0[0];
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

  // ---------------------------------------------------------------------------
  // Write pipeline to the response, clocks k + 1 to k + 3
  // ---------------------------------------------------------------------------
  reg [3:1] wp_valid_q;
  reg [3:1] wp_host_q;
  reg [3:1] wp_refused_q;
  reg [3:1] wp_prog_err_q;
  reg [SW-1:0] wp_status_clr_q[1:3];
  reg [HCE_TAPS-1:0] wp_clamp_clr_q[1:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_valid_q <= 3'b000;
    end else begin
      wp_valid_q <= {wp_valid_q[2:1], wr_valid_s0};
    end
  end

  always @(posedge clk) begin
    wp_host_q          <= {wp_host_q[2:1], wr_host & ~wr_strb_bad};
    wp_refused_q       <= {wp_refused_q[2:1], wr_local_refused};
    wp_prog_err_q      <= {wp_prog_err_q[2:1], wr_local_prog_err};
    wp_status_clr_q[1] <= wr_status_clr;
    wp_status_clr_q[2] <= wp_status_clr_q[1];
    wp_status_clr_q[3] <= wp_status_clr_q[2];
    wp_clamp_clr_q[1]  <= wr_clamp_clr;
    wp_clamp_clr_q[2]  <= wp_clamp_clr_q[1];
    wp_clamp_clr_q[3]  <= wp_clamp_clr_q[2];
  end

  // Only a valid write clears or raises anything
  wire write_s3 = wp_valid_q[3];
  wire host_s3 = wp_host_q[3];
  wire [SW-1:0] clear_s3 = write_s3 ? wp_status_clr_q[3] : {SW{1'b0}};
  wire [HCE_TAPS-1:0] clamp_clear_s3 = write_s3 ? wp_clamp_clr_q[3] : {HCE_TAPS{1'b0}};

  reg [SW-1:0] write_flags_s3;
  always @(*) begin
    write_flags_s3 = {SW{1'b0}};
    if (write_s3 && host_s3) begin
      write_flags_s3[HCE_ST_LATE]       = host_wr_late;
      write_flags_s3[HCE_ST_BUSY]       = host_wr_busy;
      write_flags_s3[HCE_ST_PROG_ERR]   = host_wr_prog_err;
      write_flags_s3[HCE_ST_BANK0_FREE] = host_wr_bank_free[0];
      write_flags_s3[HCE_ST_BANK1_FREE] = host_wr_bank_free[1];
    end else if (write_s3) begin
      write_flags_s3[HCE_ST_PROG_ERR] = wp_prog_err_q[3];
    end
  end

  assign b_push = write_s3;
  assign b_resp = (host_s3 ? host_wr_err : wp_refused_q[3]) ? RESP_SLVERR : RESP_OKAY;

  // ---------------------------------------------------------------------------
  // Status, clamp and interrupt
  // ---------------------------------------------------------------------------
  // Events from the data path are delayed so that a read or clear accepted
  // at clock k, which acts at E(k + 4), meets the events up to clock k as
  // the one-clock register unit did. Sequencer events arrive already timed.
  reg [EVENT_DELAY*HCE_TAPS-1:0] clamp_delay_q;
  reg [EVENT_DELAY-1:0] sat_delay_q;
  reg [EVENT_DELAY-1:0] trig_delay_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamp_delay_q <= {(EVENT_DELAY * HCE_TAPS) {1'b0}};
      sat_delay_q   <= {EVENT_DELAY{1'b0}};
      trig_delay_q  <= {EVENT_DELAY{1'b0}};
    end else begin
      clamp_delay_q <= {clamp_delay_q[0+:HCE_TAPS], tc_clamp_ev};
      sat_delay_q   <= {sat_delay_q[0], |comb_sat_ev};
      trig_delay_q  <= {trig_delay_q[0], regs_trig};
    end
  end

  wire [HCE_TAPS-1:0] clamp_event = clamp_delay_q[HCE_TAPS+:HCE_TAPS];

  reg [SW-1:0] event_set;
  always @(*) begin
    event_set = {SW{1'b0}};
    event_set[HCE_ST_LATE] = seq_ev_late;
    event_set[HCE_ST_PROG_ERR] = seq_ev_prog_err;
    event_set[HCE_ST_UNDERRUN] = seq_ev_underrun;
    event_set[HCE_ST_CLAMP] = |clamp_event;
    event_set[HCE_ST_SAT] = sat_delay_q[1];
    event_set[HCE_ST_TRIG] = trig_delay_q[1];
    event_set[HCE_ST_COMMIT] = seq_ev_commit;
    event_set[HCE_ST_BANK0_FREE] = seq_ev_bank0_free;
    event_set[HCE_ST_BANK1_FREE] = seq_ev_bank1_free;
    event_set[HCE_ST_PLAY_END] = seq_ev_play_end;
  end

  reg [SW-1:0] status_q;
  reg [HCE_TAPS-1:0] clamp_q;

  // An event of clock k is dropped when the write accepted at k clears it,
  // because no read sees it and it must not reach irq.
  wire [SW-1:0] clear_s2 = wp_valid_q[2] ? wp_status_clr_q[2] : {SW{1'b0}};
  wire [SW-1:0] event_kept = event_set & ~clear_s2;

  wire [SW-1:0] status_seen = (status_q & ~clear_s3) | write_flags_s3;
  wire [HCE_TAPS-1:0] clamp_seen = clamp_q & ~clamp_clear_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= {SW{1'b0}};
      clamp_q  <= {HCE_TAPS{1'b0}};
      irq      <= 1'b0;
    end else begin
      status_q <= status_seen | event_kept;
      clamp_q  <= clamp_seen | clamp_event;
      irq      <= |(status_q & irq_en_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------
  // Settings and the timebase are taken in clock k + 1, after any write of
  // clock k, and STATUS and CLAMP in clock k + 3 with the write of clock k
  // applied. Every register read leaves at E(k + 4).
  localparam [7:0] TAP_COUNT = HCE_TAPS;
  localparam [7:0] WINDOW_LENGTH = FARROW_TAPS[7:0];
  localparam [7:0] ORDER = FARROW_ORDER[7:0];
  wire [DW-1:0] config_value = {ORDER, WINDOW_LENGTH, TAP_COUNT, 4'd0, BUILD};

  wire rd_host = host_space(rd_addr_s0[AW-1:2]);
  assign host_rd_valid = rd_valid_s0 & rd_host;

  reg [4:1] rp_valid_q;
  reg [4:1] rp_host_q;
  reg [4:1] rp_ram_q;
  reg [4:0] rp_select_q[1:4];
  reg rp_output_q;
  reg [CW-1:0] rp_count_q;
  reg [DW-1:0] rp_data_q[2:4];
  reg [DW-1:0] count_shadow_q;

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

  wire [4:0] rd_select_s1 = rp_select_q[1];
  wire rd_output_s1 = rp_output_q;

  reg [DW-1:0] rd_value_s1;
  always @(*) begin
    rd_value_s1 = {DW{1'b0}};
    case (rd_select_s1)
      SEL_ID: rd_value_s1 = HCE_ID_VALUE;
      SEL_CONFIG: rd_value_s1 = config_value;
      SEL_LATENCY: rd_value_s1 = HCE_LATENCY;
      SEL_COMMIT_LEAD: rd_value_s1 = HCE_COMMIT_LEAD;
      SEL_S_MIN: rd_value_s1 = HCE_S_MIN;
      SEL_IRQ_EN: rd_value_s1[SW-1:0] = irq_en_q;
      SEL_COUNT_LO: rd_value_s1 = rp_count_q[DW-1:0];
      SEL_COUNT_HI: rd_value_s1 = count_shadow_q;
      SEL_TRIG_LO: rd_value_s1 = regs_trig_time[DW-1:0];
      SEL_TRIG_HI: rd_value_s1 = regs_trig_time[CW-1:DW];
      SEL_OUT_CTRL: rd_value_s1[0] = format_q[rd_output_s1];
      SEL_ATTEN: rd_value_s1[HCE_ATT_WIDTH-1:0] = att_q[rd_output_s1*HCE_ATT_WIDTH+:HCE_ATT_WIDTH];
      SEL_NOISE_LEVEL:
      rd_value_s1[NOISE_WIDTH-1:0] = noise_level_q[rd_output_s1*NOISE_WIDTH+:NOISE_WIDTH];
      SEL_SEED0: rd_value_s1 = seed_q[rd_output_s1*SEED_WIDTH+0*DW+:DW];
      SEL_SEED1: rd_value_s1 = seed_q[rd_output_s1*SEED_WIDTH+1*DW+:DW];
      SEL_SEED2: rd_value_s1 = seed_q[rd_output_s1*SEED_WIDTH+2*DW+:DW];
      SEL_SEED3: rd_value_s1 = seed_q[rd_output_s1*SEED_WIDTH+3*DW+:DW];
      SEL_SAT_I: rd_value_s1 = comb_sat_i[rd_output_s1*HCE_SAT_COUNT_WIDTH+:HCE_SAT_COUNT_WIDTH];
      SEL_SAT_Q: rd_value_s1 = comb_sat_q[rd_output_s1*HCE_SAT_COUNT_WIDTH+:HCE_SAT_COUNT_WIDTH];
      default: rd_value_s1 = {DW{1'b0}};
    endcase
  end

  reg [DW-1:0] rd_value_s3;
  always @(*) begin
    rd_value_s3 = rp_data_q[3];
    if (rp_select_q[3] == SEL_STATUS) begin
      rd_value_s3 = {{(DW - SW) {1'b0}}, status_seen};
    end else if (rp_select_q[3] == SEL_CLAMP) begin
      rd_value_s3 = {{(DW - HCE_TAPS) {1'b0}}, clamp_seen};
    end
  end

  always @(posedge clk) begin
    rp_host_q      <= {rp_host_q[3:1], rd_host};
    rp_ram_q       <= {rp_ram_q[3:1], rd_addr_s0[AW-1]};
    rp_select_q[1] <= reg_select(rd_addr_s0[AW-1:2]);
    rp_select_q[2] <= rp_select_q[1];
    rp_select_q[3] <= rp_select_q[2];
    rp_select_q[4] <= rp_select_q[3];
    rp_output_q    <= rd_addr_s0[6];
    rp_count_q     <= slot_count;
    rp_data_q[2]   <= rd_value_s1;
    rp_data_q[3]   <= rp_data_q[2];
    rp_data_q[4]   <= rd_value_s3;
  end

  // A scenario RAM read answers on its own, once it has issued
  wire local_read_s4 = rp_valid_q[4] & ~rp_host_q[4];
  wire local_none_s4 = (rp_select_q[4] == SEL_NONE);
  wire host_read_s4 = rp_valid_q[4] & rp_host_q[4] & ~rp_ram_q[4];
  wire read_error_s4 = host_read_s4 ? host_rd_err : local_none_s4;

  assign r_push = local_read_s4 | host_read_s4 | host_ram_done;
  assign r_data = host_ram_done ? host_ram_data : host_read_s4 ? host_rd_data :
      local_none_s4 ? {DW{1'b0}} : rp_data_q[4];
  assign r_resp = (~host_ram_done & read_error_s4) ? RESP_SLVERR : RESP_OKAY;

endmodule
