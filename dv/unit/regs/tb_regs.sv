// ============================================================================
// tb_regs.sv  Unit testbench of the registers and host commits
// ============================================================================

`timescale 1ns / 1ps

module tb_regs;
  import tb_regs_pkg::*;

  `include "hce_farrow_coef.vh"

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam bit [3:0] BUILD = 4'd1;
  localparam bit [7:0] FARROW_W = FARROW_TAPS;
  localparam bit [7:0] FARROW_M = FARROW_ORDER;
  localparam bit [127:0] SEED0 = 128'h0123_4567_89AB_CDEF_FEDC_BA98_7654_3210;
  localparam bit [127:0] SEED1 = 128'h5A5A_C3C3_0F0F_F00F_1357_9BDF_2468_ACE0;
  localparam int NARROW_LOW = 5;
  localparam longint WATCHDOG_CLOCKS = 400_000;
  localparam int RANDOM_TRANSFERS = 1500;

  localparam bit [14:0] A_ID = 15'h0000;
  localparam bit [14:0] A_CONFIG = 15'h0004;
  localparam bit [14:0] A_LATENCY = 15'h0008;
  localparam bit [14:0] A_COMMIT_LEAD = 15'h000C;
  localparam bit [14:0] A_S_MIN = 15'h0010;
  localparam bit [14:0] A_STATUS = 15'h0020;
  localparam bit [14:0] A_IRQ_EN = 15'h0024;
  localparam bit [14:0] A_CLAMP = 15'h0028;
  localparam bit [14:0] A_COUNT_LO = 15'h0030;
  localparam bit [14:0] A_COUNT_HI = 15'h0034;
  localparam bit [14:0] A_TRIG_LO = 15'h0038;
  localparam bit [14:0] A_TRIG_HI = 15'h003C;
  localparam bit [14:0] A_OUT = 15'h0100;
  localparam bit [14:0] A_COMMIT_LO = 15'h0200;
  localparam bit [14:0] A_COMMIT_HI = 15'h0204;
  localparam bit [14:0] A_COMMIT_CTRL = 15'h0208;
  localparam bit [14:0] A_SEQ_STATE = 15'h020C;
  localparam bit [14:0] A_STAGE = 15'h1000;

  // ==========================================================================
  // Clock, reset and the device
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1.111 clk = ~clk;
  initial #0.2 rst_n = 1'b0;

  tb_axi_if axi (.clk(clk));
  tb_axi_master master;

  logic trigger = 1'b0;
  logic irq;
  logic [63:0] regs_count;
  logic regs_trig;
  logic [63:0] regs_trig_time;
  logic [31:0] regs_att;
  logic [1:0] regs_format;
  logic [39:0] regs_noise_level;
  logic [1:0] regs_noise_reseed;
  logic [255:0] regs_seed;
  logic [1:0] regs_sat_clear;
  logic [11:0] tc_clamp_ev = '0;
  logic [1:0] comb_sat_ev = '0;
  logic [63:0] comb_sat_i = '0;
  logic [63:0] comb_sat_q = '0;

  logic seq_ev_late;
  logic seq_ev_prog_err;
  logic seq_ev_underrun;
  logic seq_ev_commit;
  logic seq_ev_bank0_free;
  logic seq_ev_bank1_free;
  logic seq_ev_play_end;
  logic host_wr_valid;
  logic [14:0] host_wr_addr;
  logic [31:0] host_wr_data;
  logic host_rd_valid;
  logic [14:0] host_rd_addr;
  logic [63:0] host_count;
  logic host_wr_err;
  logic host_wr_late;
  logic host_wr_busy;
  logic host_wr_prog_err;
  logic [1:0] host_wr_bank_free;
  logic [31:0] host_rd_data;
  logic host_rd_err;
  logic host_ram_done;
  logic [31:0] host_ram_data;
  logic [12*341-1:0] seq_pend_fields;
  logic [11:0] seq_pend_mask;
  logic seq_pend_valid;
  logic seq_apply;
  logic [1:0] seq_apply_lane;

  hce_regs #(
      .BUILD       (BUILD),
      .SEED_RESET_0(SEED0),
      .SEED_RESET_1(SEED1)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axi_awaddr     (axi.awaddr),
      .s_axi_awprot     (3'b000),
      .s_axi_awvalid    (axi.awvalid),
      .s_axi_awready    (axi.awready),
      .s_axi_wdata      (axi.wdata),
      .s_axi_wstrb      (axi.wstrb),
      .s_axi_wvalid     (axi.wvalid),
      .s_axi_wready     (axi.wready),
      .s_axi_bresp      (axi.bresp),
      .s_axi_bvalid     (axi.bvalid),
      .s_axi_bready     (axi.bready),
      .s_axi_araddr     (axi.araddr),
      .s_axi_arprot     (3'b000),
      .s_axi_arvalid    (axi.arvalid),
      .s_axi_arready    (axi.arready),
      .s_axi_rdata      (axi.rdata),
      .s_axi_rresp      (axi.rresp),
      .s_axi_rvalid     (axi.rvalid),
      .s_axi_rready     (axi.rready),
      .trigger          (trigger),
      .irq              (irq),
      .regs_count       (regs_count),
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
      .host_ram_data    (host_ram_data)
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

  // A second timebase with a narrow low part crosses its carry every few
  // clocks, which checks the split increment against the exact count.
  logic [63:0] narrow_count;
  logic narrow_trig;
  logic [63:0] narrow_trig_time;

  hce_regs_timebase #(
      .LOW_WIDTH(NARROW_LOW)
  ) u_narrow_timebase (
      .clk           (clk),
      .rst_n         (rst_n),
      .trigger       (trigger),
      .regs_count    (narrow_count),
      .regs_trig     (narrow_trig),
      .regs_trig_time(narrow_trig_time)
  );

  // ==========================================================================
  // Clock index
  // ==========================================================================
  // Read at an edge, cyc is the index k of that edge counted from E(0).
  longint cyc;
  longint total_clocks = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cyc <= 0;
    else cyc <= cyc + 1;
  end

  always @(posedge clk) begin
    total_clocks <= total_clocks + 1;
    if (total_clocks > WATCHDOG_CLOCKS) $fatal(1, "watchdog: %0d clocks", total_clocks);
  end

  // ==========================================================================
  // Monitor and scoreboard
  // ==========================================================================
  typedef struct {
    longint    k;
    bit [14:0] addr;
    int        resp;
  } exp_write_t;

  typedef struct {
    longint    k;
    bit [14:0] addr;
    bit [31:0] data;
    bit [31:0] mask;
    int        resp;
    int        kind;
  } exp_read_t;

  regs_model model;
  exp_write_t exp_writes[$];
  exp_read_t exp_reads[$];

  bit aw_seen;
  bit w_seen;
  bit [14:0] aw_addr_seen;
  bit [31:0] w_data_seen;
  bit [3:0] w_strb_seen;
  bit trig_level_seen = 1'b1;
  longint trig_edge_k = -100;

  longint last_write_k;
  longint last_read_k;

  longint writes_checked = 0;
  longint reads_checked = 0;
  longint applies_checked = 0;
  longint trig_pulses_checked = 0;
  longint setting_edges_checked = 0;
  longint irq_checks = 0;

  bit [31:0] sat_i_hist[longint];
  bit [31:0] sat_q_hist[longint];

  bit exp_format[2];
  bit [15:0] exp_att[2];
  bit [19:0] exp_noise[2];
  bit [31:0] exp_seed[2][4];

  function automatic void reset_expected_settings();
    for (int o = 0; o < 2; o++) begin
      exp_format[o] = 1'b0;
      exp_att[o] = 16'h8000;
      exp_noise[o] = '0;
      for (int w = 0; w < 4; w++) exp_seed[o][w] = (o == 0) ? SEED0[32*w+:32] : SEED1[32*w+:32];
    end
  endfunction

  task automatic check_settings(longint k);
    bit [1:0] exp_reseed = '0;
    bit [1:0] exp_clear = '0;
    while (model.settings.size() > 0 && model.settings[0].k <= k - 3) begin
      setting_t s = model.settings.pop_front();
      case (s.kind)
        SET_FORMAT: exp_format[s.output_index] = s.value[0];
        SET_ATTEN: exp_att[s.output_index] = s.value[15:0];
        SET_NOISE: exp_noise[s.output_index] = s.value[19:0];
        SET_SEED: exp_seed[s.output_index][s.word] = s.value;
        SET_RESEED: if (s.k == k - 3) exp_reseed[s.output_index] = 1'b1;
        SET_SAT_CLEAR: if (s.k == k - 3) exp_clear[s.output_index] = 1'b1;
        default: ;
      endcase
    end
    for (int o = 0; o < 2; o++) begin
      if (regs_format[o] !== exp_format[o] || regs_att[16*o+:16] !== exp_att[o] ||
          regs_noise_level[20*o+:20] !== exp_noise[o])
        $fatal(1, "E(%0d): output %0d settings %b %h %h, expected %b %h %h", k, o,
               regs_format[o], regs_att[16*o+:16], regs_noise_level[20*o+:20], exp_format[o],
               exp_att[o], exp_noise[o]);
      for (int w = 0; w < 4; w++)
        if (regs_seed[128*o+32*w+:32] !== exp_seed[o][w])
          $fatal(1, "E(%0d): seed %0d word %0d is %h, expected %h", k, o, w,
                 regs_seed[128*o+32*w+:32], exp_seed[o][w]);
    end
    if (regs_noise_reseed !== exp_reseed)
      $fatal(1, "E(%0d): reseed %b, expected %b", k, regs_noise_reseed, exp_reseed);
    if (regs_sat_clear !== exp_clear)
      $fatal(1, "E(%0d): saturation clear %b, expected %b", k, regs_sat_clear, exp_clear);
    setting_edges_checked++;
  endtask

  task automatic check_apply(longint k);
    if (seq_apply === 1'b1) begin
      apply_t ap;
      if (model.applies.size() == 0) $fatal(1, "E(%0d): apply with no commit pending", k);
      ap = model.applies.pop_front();
      if (ap.edge_k != k) $fatal(1, "E(%0d): apply expected at E(%0d)", k, ap.edge_k - 1);
      if (seq_apply_lane !== ap.lane)
        $fatal(1, "E(%0d): apply lane %0d, expected %0d", k, seq_apply_lane, ap.lane);
      if (seq_pend_mask !== ap.mask)
        $fatal(1, "E(%0d): apply mask %h, expected %h", k, seq_pend_mask, ap.mask);
      for (int t = 0; t < TAPS; t++)
        if (ap.mask[t] && seq_pend_fields[t*FIELD_WIDTH+:FIELD_WIDTH] !== ap.fields[t])
          $fatal(1, "E(%0d): tap %0d fields %h, expected %h", k, t,
                 seq_pend_fields[t*FIELD_WIDTH+:FIELD_WIDTH], ap.fields[t]);
      applies_checked++;
    end else if (seq_apply !== 1'b0) begin
      $fatal(1, "E(%0d): apply is %b", k, seq_apply);
    end
    if (model.applies.size() > 0 && model.applies[0].edge_k <= k)
      $fatal(1, "E(%0d): apply expected at E(%0d) did not come", k, model.applies[0].edge_k - 1);
  endtask

  // A change of clock j reaches irq between E(j + 2) and E(j + 5), so irq
  // sampled at edge k is judged when the level was the same after clocks
  // k - 6 to k - 3.
  task automatic check_irq(longint k);
    int level;
    if (!(model.irq_at.exists(k - 3) && model.irq_at.exists(k - 6))) return;
    level = model.irq_at[k-3];
    if (level < 0) return;
    for (longint j = k - 6; j < k - 3; j++) if (model.irq_at[j] != level) return;
    if (irq !== level[0]) $fatal(1, "E(%0d): irq %b, expected %0d", k, irq, level);
    irq_checks++;
    if (model.irq_at.exists(k - 16)) model.irq_at.delete(k - 16);
  endtask

  // Requests accepted at the previous edge, taken one edge late so that the
  // data path events of their clock are known first
  bit prev_write = 1'b0;
  bit prev_read = 1'b0;
  bit [14:0] prev_write_addr;
  bit [31:0] prev_write_data;
  bit [3:0] prev_write_strb;
  bit [14:0] prev_read_addr;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      prev_write = 1'b0;
      prev_read  = 1'b0;
    end
    if (rst_n === 1'b1 && model != null) begin
      longint k;
      longint p;
      bit [10:0] events;
      k = cyc;
      p = k - 1;
      events = '0;

      model.advance(p);

      // Events sampled at this edge come from clock p
      events[ST_SAT] = |comb_sat_ev;
      model.exact_events(events, tc_clamp_ev);
      if (trigger === 1'b1 && !trig_level_seen) begin
        model.trigger(k);
        trig_edge_k = k;
      end
      trig_level_seen = (trigger === 1'b1);

      // Requests of clock p, the write before the read
      if (prev_write) begin
        exp_write_t ew;
        ew.k = p;
        ew.addr = prev_write_addr;
        ew.resp = model.write(p, prev_write_addr, prev_write_data, prev_write_strb);
        exp_writes.push_back(ew);
      end
      if (prev_read) begin
        exp_read_t er;
        er.k = p;
        er.addr = prev_read_addr;
        er.resp = model.read(p, prev_read_addr, er.data, er.mask, er.kind);
        exp_reads.push_back(er);
      end
      model.record_irq(p);
      prev_write = 1'b0;
      prev_read  = 1'b0;

      // Handshakes at this edge
      if (axi.awvalid && axi.awready) begin
        aw_seen = 1'b1;
        aw_addr_seen = axi.awaddr;
      end
      if (axi.wvalid && axi.wready) begin
        w_seen = 1'b1;
        w_data_seen = axi.wdata;
        w_strb_seen = axi.wstrb;
      end
      if (aw_seen && w_seen) begin
        prev_write = 1'b1;
        prev_write_addr = aw_addr_seen;
        prev_write_data = w_data_seen;
        prev_write_strb = w_strb_seen;
        aw_seen = 1'b0;
        w_seen = 1'b0;
        last_write_k = k;
      end
      if (axi.arvalid && axi.arready) begin
        prev_read = 1'b1;
        prev_read_addr = axi.araddr;
        last_read_k = k;
      end

      // Responses
      if (axi.bvalid && axi.bready) begin
        exp_write_t ew;
        if (exp_writes.size() == 0) $fatal(1, "E(%0d): write response with no write", k);
        ew = exp_writes.pop_front();
        if (axi.bresp !== 2'(ew.resp))
          $fatal(1, "E(%0d): write %h at E(%0d) answered %0d, expected %0d", k, ew.addr, ew.k,
                 axi.bresp, ew.resp);
        writes_checked++;
      end
      if (axi.rvalid && axi.rready) begin
        exp_read_t er;
        bit [31:0] expected;
        if (exp_reads.size() == 0) $fatal(1, "E(%0d): read response with no read", k);
        er = exp_reads.pop_front();
        expected = er.data;
        if (er.kind == READ_SAT_I) expected = sat_i_hist[er.k+2];
        if (er.kind == READ_SAT_Q) expected = sat_q_hist[er.k+2];
        if (axi.rresp !== 2'(er.resp) || ((axi.rdata ^ expected) & er.mask) !== 0)
          $fatal(1, "E(%0d): read %h at E(%0d) gave %0d %h, expected %0d %h mask %h", k, er.addr,
                 er.k, axi.rresp, axi.rdata, er.resp, expected, er.mask);
        reads_checked++;
      end

      // Outputs of the units
      check_apply(k);
      check_settings(k);
      check_irq(k);
      if (regs_trig === 1'b1) begin
        if (k < trig_edge_k + 1 || k > trig_edge_k + 4 || regs_trig_time !== 64'(4 * trig_edge_k))
          $fatal(1, "E(%0d): trigger pulse with time %0d for an edge at E(%0d)", k,
                 regs_trig_time, trig_edge_k);
        trig_pulses_checked++;
      end
      if (regs_count !== 64'(4 * k)) $fatal(1, "E(%0d): count %0d", k, regs_count);
      if (narrow_count !== 64'(4 * k)) $fatal(1, "E(%0d): narrow count %0d", k, narrow_count);
      if (narrow_trig !== regs_trig || (regs_trig && narrow_trig_time !== regs_trig_time))
        $fatal(1, "E(%0d): narrow trigger time %0d", k, narrow_trig_time);
      sat_i_hist[k] = comb_sat_i[31:0];
      sat_q_hist[k] = comb_sat_q[63:32];
      if (sat_i_hist.exists(k - 64)) sat_i_hist.delete(k - 64);
      if (sat_q_hist.exists(k - 64)) sat_q_hist.delete(k - 64);
    end
  end

  // Both outputs carry the same saturation counts, so the history above keeps
  // one word of each bus.
  always @(posedge clk) begin
    if ($urandom_range(0, 40) == 0) begin
      bit [31:0] value;
      value = $urandom;
      comb_sat_i <= {value, value};
      comb_sat_q <= {value ^ 32'h5555_AAAA, value ^ 32'h5555_AAAA};
    end
  end

  // ==========================================================================
  // AXI4-Lite master
  // ==========================================================================
  task automatic axi_write(bit [14:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                           int aw_delay = 0, int w_delay = 0);
    bit done;
    master.write(addr, data, strb, aw_delay, w_delay, done);
  endtask

  task automatic axi_read(bit [14:0] addr, int delay = 0);
    bit done;
    master.read(addr, delay, done);
  endtask

  // Present a write so that its handshakes complete at edge kk
  task automatic write_at(longint kk, bit [14:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit ready;
    if (cyc >= kk) $fatal(1, "write planned at E(%0d) too late, now E(%0d)", kk, cyc);
    while (cyc != kk - 1) @(posedge clk);
    master.write_now(addr, data, strb, ready);
    if (!ready) $fatal(1, "write channel busy at E(%0d)", kk);
    if (last_write_k != kk) $fatal(1, "write accepted at E(%0d), planned E(%0d)", last_write_k, kk);
  endtask

  task automatic read_at(longint kk, bit [14:0] addr);
    bit ready;
    if (cyc >= kk) $fatal(1, "read planned at E(%0d) too late", kk);
    while (cyc != kk - 1) @(posedge clk);
    master.read_now(addr, ready);
    if (!ready) $fatal(1, "read channel busy at E(%0d)", kk);
    if (last_read_k != kk) $fatal(1, "read accepted at E(%0d), planned E(%0d)", last_read_k, kk);
  endtask

  task automatic expect_write(bit [14:0] addr, bit [31:0] data, int resp, bit [3:0] strb = 4'hF);
    axi_write(addr, data, strb);
    if (master.last_bresp != resp)
      $fatal(1, "write %h <- %h answered %0d, test expects %0d", addr, data, master.last_bresp, resp);
  endtask

  task automatic expect_read(bit [14:0] addr, bit [31:0] data, int resp = OKAY);
    axi_read(addr);
    if (master.last_rresp != resp || master.last_rdata != data)
      $fatal(1, "read %h gave %0d %h, test expects %0d %h", addr, master.last_rresp, master.last_rdata, resp,
             data);
  endtask

  task automatic wait_clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic pulse_clamp(longint kk, bit [11:0] bits);
    while (cyc != kk - 1) @(posedge clk);
    tc_clamp_ev <= bits;
    @(posedge clk);
    tc_clamp_ev <= '0;
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Asserted at an arbitrary point of the clock and released just after an
  // edge, as the reset synchronizer does. An E(0) write and read of IRQ_EN
  // follow every release, so the read must see the written value.
  task automatic apply_reset(real offset, int hold);
    bit [31:0] enable = $urandom;
    #(offset);
    master.abandon();
    rst_n = 1'b0;
    tc_clamp_ev = '0;
    comb_sat_ev = '0;
    model.reset();
    exp_writes.delete();
    exp_reads.delete();
    aw_seen = 1'b0;
    w_seen = 1'b0;
    trig_level_seen = 1'b1;
    trig_edge_k = -100;
    reset_expected_settings();
    repeat (hold) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    axi.awaddr  <= A_IRQ_EN;
    axi.wdata   <= enable;
    axi.wstrb   <= 4'hF;
    axi.awvalid <= 1'b1;
    axi.wvalid  <= 1'b1;
    axi.araddr  <= A_IRQ_EN;
    axi.arvalid <= 1'b1;
    @(posedge clk);
    if (!(axi.awready && axi.wready && axi.arready)) $fatal(1, "not ready at E(0)");
    axi.awvalid <= 1'b0;
    axi.wvalid  <= 1'b0;
    axi.arvalid <= 1'b0;
    while (master.b_done < 1 || master.r_done < 1) @(posedge clk);
    if (last_write_k != 0 || last_read_k != 0)
      $fatal(1, "E(0) accesses accepted at E(%0d) and E(%0d)", last_write_k, last_read_k);
    if (master.last_rdata != {21'd0, enable[10:0]}) $fatal(1, "E(0) read %h", master.last_rdata);
  endtask

  // ==========================================================================
  // Directed tests
  // ==========================================================================
  task automatic test_reset_values();
    bit [31:0] config_word = {FARROW_M, FARROW_W, 8'd12, 4'd0, BUILD};
    expect_read(A_ID, 32'h4843_4531);
    expect_read(A_CONFIG, config_word);
    expect_read(A_LATENCY, 41);
    expect_read(A_COMMIT_LEAD, 64);
    expect_read(A_S_MIN, 128);
    expect_read(A_STATUS, 0);
    expect_read(A_CLAMP, 0);
    expect_read(A_TRIG_LO, 0);
    expect_read(A_TRIG_HI, 0);
    expect_read(A_COUNT_HI, 0);
    for (int o = 0; o < 2; o++) begin
      bit [14:0] base = A_OUT + 15'(64 * o);
      bit [127:0] seed = (o == 0) ? SEED0 : SEED1;
      expect_read(base + 15'h00, 0);
      expect_read(base + 15'h04, 32'h8000);
      expect_read(base + 15'h08, 0);
      expect_read(base + 15'h0C, 0);
      for (int w = 0; w < 4; w++) expect_read(base + 15'h10 + 15'(4 * w), seed[32*w+:32]);
      expect_read(base + 15'h28, 0);
    end
    expect_read(A_COMMIT_LO, 0);
    expect_read(A_COMMIT_HI, 0);
    expect_read(A_COMMIT_CTRL, 0);
    expect_read(A_SEQ_STATE, 0);
    for (int i = 0; i < 24; i++) expect_read(A_STAGE + 15'($urandom_range(0, 191) * 4), 0);
    if (regs_att !== {16'h8000, 16'h8000} || regs_seed !== {SEED1, SEED0} || regs_format !== 0 ||
        regs_noise_level !== 0 || seq_pend_valid !== 0 || irq !== 0)
      $fatal(1, "setting outputs out of reset are wrong");
    $display("reset values checked");
  endtask

  task automatic test_status();
    longint kk;
    bit [31:0] value;

    // A clamp event of the clock after a clear survives it. The event of
    // clock k is sampled at E(k + 1).
    expect_write(A_IRQ_EN, 32'h7FF, OKAY);
    kk = cyc + 4;
    fork
      write_at(kk, A_CLAMP, 32'hFFF);
      pulse_clamp(kk + 2, 12'h008);
    join
    expect_read(A_CLAMP, 32'h008);
    axi_read(A_STATUS);
    if (!master.last_rdata[ST_CLAMP]) $fatal(1, "clamp status not set");
    wait_clocks(4);
    if (irq !== 1'b1) $fatal(1, "irq low with an enabled flag set");

    // One of the clear's own clock is cleared with it
    kk = cyc + 4;
    fork
      write_at(kk, A_CLAMP, 32'h00C);
      pulse_clamp(kk + 1, 12'h004);
    join
    expect_read(A_CLAMP, 32'h000);

    // Write one to clear, zeros leave flags alone
    expect_write(A_STATUS, 32'h0, OKAY);
    axi_read(A_STATUS);
    if (!master.last_rdata[ST_CLAMP]) $fatal(1, "status cleared by zeros");
    expect_write(A_STATUS, 32'h7FF, OKAY);
    expect_read(A_STATUS, 0);
    wait_clocks(4);
    if (irq !== 1'b0) $fatal(1, "irq high with every flag clear");

    // Saturation events from both combiners
    @(posedge clk);
    comb_sat_ev <= 2'b10;
    @(posedge clk);
    comb_sat_ev <= 2'b00;
    axi_read(A_STATUS);
    if (!master.last_rdata[ST_SAT]) $fatal(1, "saturation status not set");
    expect_write(A_STATUS, 32'h7FF, OKAY);

    // Interrupt enable masks the line
    expect_write(A_IRQ_EN, 32'h0, OKAY);
    @(posedge clk);
    comb_sat_ev <= 2'b01;
    @(posedge clk);
    comb_sat_ev <= 2'b00;
    wait_clocks(4);
    if (irq !== 1'b0) $fatal(1, "irq high with the flag disabled");
    expect_write(A_IRQ_EN, 32'h020, OKAY);
    wait_clocks(3);
    if (irq !== 1'b1) $fatal(1, "irq low after enabling a set flag");
    expect_write(A_STATUS, 32'h7FF, OKAY);
    value = 0;
    expect_write(A_IRQ_EN, value, OKAY);
    $display("status, clamp and interrupt checked");
  endtask

  task automatic test_count();
    longint kk = cyc + 3;
    bit [63:0] count = 64'(4 * kk);
    read_at(kk, A_COUNT_LO);
    if (master.last_rdata != count[31:0]) $fatal(1, "COUNT_LO %h at E(%0d)", master.last_rdata, kk);
    expect_read(A_COUNT_HI, count[63:32]);
    $display("count checked");
  endtask

  task automatic test_trigger();
    longint edge_k;
    bit [63:0] time_value;
    @(posedge clk);
    #0.7 trigger = 1'b1;
    @(posedge clk);
    edge_k = cyc;
    time_value = 64'(4 * edge_k);
    wait_clocks(6);
    expect_read(A_TRIG_LO, time_value[31:0]);
    expect_read(A_TRIG_HI, time_value[63:32]);
    axi_read(A_STATUS);
    if (!master.last_rdata[ST_TRIG]) $fatal(1, "trigger flag not set");
    #0.3 trigger = 1'b0;
    wait_clocks(5);
    expect_read(A_TRIG_LO, time_value[31:0]);
    expect_write(A_STATUS, 32'h7FF, OKAY);
    if (trig_pulses_checked == 0) $fatal(1, "no trigger pulse seen");
    $display("trigger at E(%0d) checked", edge_k);
  endtask

  task automatic test_refusals();
    bit [14:0] unmapped[] = '{
        15'h0014,
        15'h0018,
        15'h002C,
        15'h0040,
        15'h00FC,
        15'h012C,
        15'h017C,
        15'h0180,
        15'h01FC,
        15'h0210,
        15'h030C,
        15'h0318,
        15'h0400,
        15'h1300,
        15'h13FC,
        15'h2000,
        15'h3FFC
    };
    bit [14:0] read_only[] = '{
        A_ID,
        A_CONFIG,
        A_LATENCY,
        A_COMMIT_LEAD,
        A_S_MIN,
        A_COUNT_LO,
        A_COUNT_HI,
        A_TRIG_LO,
        A_TRIG_HI,
        A_OUT + 15'h20,
        A_OUT + 15'h64,
        A_SEQ_STATE
    };
    foreach (unmapped[i]) begin
      expect_write(unmapped[i], $urandom, SLVERR);
      expect_read(unmapped[i], 0, SLVERR);
    end
    foreach (read_only[i]) expect_write(read_only[i], $urandom, SLVERR);
    expect_read(A_STATUS, 0);

    // Partial strobes change nothing, here and in the sequencer's space
    expect_write(A_OUT + 15'h04, 32'h1234, SLVERR, 4'b0011);
    expect_write(A_STAGE + 15'h44, 32'hFFFF_FFFF, SLVERR, 4'b1110);
    expect_write(A_COMMIT_LO, 32'hFFFF_FFFF, SLVERR, 4'b0000);
    expect_read(A_OUT + 15'h04, 32'h8000);
    expect_read(A_STAGE + 15'h44, 0);
    expect_read(A_COMMIT_LO, 0);

    // Address bits [1:0] are ignored
    expect_write(A_OUT + 15'h47, 32'h0000_4321, OKAY);
    expect_read(A_OUT + 15'h45, 32'h0000_4321);
    expect_read(A_STATUS, 0);

    // Nonzero noise levels below 2.0 are refused with PROG_ERR
    expect_write(A_OUT + 15'h08, 32'h000C_0001, SLVERR);
    axi_read(A_STATUS);
    if (master.last_rdata != (1 << ST_PROG_ERR)) $fatal(1, "noise refusal flags %h", master.last_rdata);
    expect_write(A_STATUS, 32'h7FF, OKAY);
    expect_write(A_OUT + 15'h08, 32'h0000_1FFF, SLVERR);
    expect_write(A_OUT + 15'h48, 32'h000B_0003, SLVERR);
    expect_write(A_OUT + 15'h48, 32'h000D_0000, OKAY);
    expect_write(A_OUT + 15'h48, 32'h000C_0002, OKAY);
    expect_write(A_OUT + 15'h08, 32'h0000_2000, OKAY);
    expect_write(A_OUT + 15'h08, 32'h000D_0001, OKAY);
    expect_write(A_OUT + 15'h48, 32'h000F_0001, OKAY);
    expect_write(A_OUT + 15'h48, 32'hFFF0_0000, OKAY);
    expect_read(A_OUT + 15'h48, 32'h0000_0000);
    expect_write(A_OUT + 15'h48, 32'h0000_0000, OKAY);
    expect_read(A_OUT + 15'h08, 32'h000D_0001);
    expect_write(A_STATUS, 32'h7FF, OKAY);

    // Write-only and trigger registers read zero and act on bit 0
    expect_write(A_OUT + 15'h0C, 32'h1, OKAY);
    expect_write(A_OUT + 15'h68, 32'h1, OKAY);
    expect_write(A_OUT + 15'h28, 32'hFFFF_FFFE, OKAY);
    expect_read(A_OUT + 15'h0C, 0);
    expect_read(A_OUT + 15'h68, 0);
    $display("refused accesses checked");
  endtask

  task automatic set_commit_time(bit [63:0] t);
    expect_write(A_COMMIT_LO, t[31:0], OKAY);
    expect_write(A_COMMIT_HI, t[63:32], OKAY);
  endtask

  task automatic fill_stage(int tap);
    for (int w = 0; w < WORDS; w++) begin
      bit [31:0] value = $urandom;
      if (w == 10) value = 32'h000F_FFF0;
      if (w == 11) value = 32'h0008_0001;
      expect_write(A_STAGE + 15'(64 * tap + 4 * w), value, OKAY);
    end
  endtask

  task automatic wait_applied(longint previous);
    while (applies_checked == previous) @(posedge clk);
  endtask

  // Commit write accepted at kk with T = 4 * kk + offset
  task automatic commit_at(longint kk, longint offset, bit [31:0] ctrl, int resp);
    bit [63:0] t = 64'(4 * kk + offset);
    set_commit_time(t);
    write_at(kk, A_COMMIT_CTRL, ctrl);
    if (master.last_bresp != resp)
      $fatal(1, "commit at E(%0d) with T = 4k + %0d answered %0d, test expects %0d", kk, offset,
             master.last_bresp, resp);
  endtask

  task automatic test_commits();
    longint kk;
    longint applied;
    bit [63:0] pend;

    for (int tap = 0; tap < TAPS; tap++) fill_stage(tap);
    expect_write(A_STATUS, 32'h7FF, OKAY);

    // Exactly the lead is accepted, lanes 0 to 3
    for (int lane = 0; lane < 4; lane++) begin
      applied = applies_checked;
      kk = cyc + 40;
      commit_at(kk, LEAD + lane, 32'(12'hA5A + lane), OKAY);
      expect_read(A_SEQ_STATE, 1);
      wait_applied(applied);
      expect_read(A_SEQ_STATE, 0);
      axi_read(A_STATUS);
      if (!master.last_rdata[ST_COMMIT]) $fatal(1, "commit flag not set");
      expect_write(A_STATUS, 32'h7FF, OKAY);
    end

    // One sample less is late
    kk = cyc + 40;
    commit_at(kk, LEAD - 1, 32'hFFF, SLVERR);
    axi_read(A_STATUS);
    if (master.last_rdata != (1 << ST_LATE)) $fatal(1, "late commit flags %h", master.last_rdata);
    expect_write(A_STATUS, 32'h7FF, OKAY);
    expect_read(A_SEQ_STATE, 0);

    // A commit in the past is late too
    kk = cyc + 40;
    commit_at(kk, -400, 32'hFFF, SLVERR);
    expect_write(A_STATUS, 32'h7FF, OKAY);

    // Busy while pending, until the clock of the pending sample
    applied = applies_checked;
    kk = cyc + 40;
    commit_at(kk, LEAD + 2000 + 2, 32'h00F, OKAY);
    pend = 64'(4 * kk + LEAD + 2002);
    kk = cyc + 40;
    commit_at(kk, 4 * 200, 32'h0F0, SLVERR);
    axi_read(A_STATUS);
    if (master.last_rdata != (1 << ST_BUSY)) $fatal(1, "busy commit flags %h", master.last_rdata);
    expect_write(A_STATUS, 32'h7FF, OKAY);

    // Staging writes after the commit are not part of it
    fill_stage(1);
    kk = longint'(pend >> 2) - 1;
    commit_at(kk, LEAD + 8, 32'hF00, SLVERR);
    wait_applied(applied);
    expect_write(A_STATUS, 32'h7FF, OKAY);

    // In the clock of its sample the commit is no longer pending
    applied = applies_checked;
    kk = cyc + 40;
    commit_at(kk, LEAD + 201, 32'h0F0, OKAY);
    pend = 64'(4 * kk + LEAD + 201);
    kk = longint'(pend >> 2);
    commit_at(kk, LEAD + 8, 32'hF00, OKAY);
    wait_applied(applied);
    wait_applied(applied + 1);
    expect_write(A_STATUS, 32'h7FF, OKAY);

    // Cancel at exactly the lead drops the commit
    kk = cyc + 40;
    commit_at(kk, LEAD + 120, 32'h0FF, OKAY);
    pend = 64'(4 * kk + LEAD + 120);
    kk = longint'((pend - LEAD) >> 2);
    write_at(kk, A_COMMIT_CTRL, 32'h8000_0000);
    expect_read(A_SEQ_STATE, 0);
    applied = applies_checked;
    wait_clocks(60);
    if (applies_checked != applied) $fatal(1, "cancelled commit applied");
    axi_read(A_STATUS);
    if (master.last_rdata[ST_COMMIT]) $fatal(1, "cancelled commit set COMMIT");

    // One sample inside the lead, the cancel is too late
    kk = cyc + 40;
    commit_at(kk, LEAD + 121, 32'hFFF, OKAY);
    pend = 64'(4 * kk + LEAD + 121);
    kk = longint'((pend - LEAD) >> 2) + 1;
    if (64'(4 * kk + LEAD) <= pend || 64'(4 * kk) > pend) $fatal(1, "cancel not inside the lead");
    write_at(kk, A_COMMIT_CTRL, 32'h8000_0FFF);
    if (master.last_bresp != OKAY) $fatal(1, "cancel refused");
    expect_read(A_SEQ_STATE, 1);
    wait_applied(applied);

    // SEQ_STATE shows the commit pending up to the clock before its sample
    for (int j = -1; j <= 2; j++) begin
      applied = applies_checked;
      kk = cyc + 40;
      commit_at(kk, LEAD + 101, 32'h001, OKAY);
      pend = 64'(4 * kk + LEAD + 101);
      read_at(longint'(pend >> 2) + j, A_SEQ_STATE);
      if (master.last_rdata != ((j < 0) ? 1 : 0))
        $fatal(1, "SEQ_STATE %h at floor(T / 4) %0d", master.last_rdata, j);
      wait_applied(applied);
    end

    // A cancel with nothing pending is accepted and does nothing
    expect_write(A_COMMIT_CTRL, 32'h8000_0000, OKAY);

    // An empty mask is accepted and applies at T
    applied = applies_checked;
    kk = cyc + 40;
    commit_at(kk, LEAD + 3, 32'h000, OKAY);
    wait_applied(applied);
    expect_write(A_STATUS, 32'h7FF, OKAY);

    // A far commit time exercises the high half of the compares
    kk = cyc + 40;
    commit_at(kk, 64'h1_0000_0000, 32'h001, OKAY);
    expect_read(A_SEQ_STATE, 1);
    kk = cyc + 40;
    commit_at(kk, LEAD, 32'h001, SLVERR);
    kk = cyc + 40;
    write_at(kk, A_COMMIT_CTRL, 32'h8000_0000);
    expect_read(A_SEQ_STATE, 0);
    expect_write(A_STATUS, 32'h7FF, OKAY);
    $display("commits checked: %0d accepted, %0d late, %0d busy, %0d dropped",
             model.accepted_commits, model.late_commits, model.busy_commits,
             model.dropped_commits);
  endtask

  // Reads and writes accepted at one edge, with the write performed first
  task automatic test_same_clock();
    longint kk;

    kk = cyc + 4;
    fork
      write_at(kk, A_IRQ_EN, 32'h155);
      read_at(kk, A_IRQ_EN);
    join
    if (master.last_rdata != 32'h155) $fatal(1, "same-clock read of IRQ_EN gave %h", master.last_rdata);

    @(posedge clk);
    comb_sat_ev <= 2'b01;
    @(posedge clk);
    comb_sat_ev <= 2'b00;
    kk = cyc + 4;
    fork
      write_at(kk, A_STATUS, 32'h020);
      read_at(kk, A_STATUS);
    join
    if (master.last_rdata[ST_SAT]) $fatal(1, "same-clock read of STATUS missed the clear");

    kk = cyc + 4;
    fork
      write_at(kk, A_COMMIT_LO, 32'hCAFE_0001);
      read_at(kk, A_COMMIT_LO);
    join
    if (master.last_rdata != 32'hCAFE_0001) $fatal(1, "same-clock read of COMMIT_LO gave %h", master.last_rdata);

    kk = cyc + 4;
    fork
      write_at(kk, A_OUT + 15'h08, 32'h0000_0005);
      read_at(kk, A_STATUS);
    join
    if (!master.last_rdata[ST_PROG_ERR]) $fatal(1, "same-clock read missed PROG_ERR");

    set_commit_time(64'd0);
    kk = cyc + 4;
    fork
      write_at(kk, A_COMMIT_CTRL, 32'h1);
      read_at(kk, A_STATUS);
    join
    if (!master.last_rdata[ST_LATE]) $fatal(1, "same-clock read missed LATE");

    // A read one clock before the write does not see it
    kk = cyc + 4;
    fork
      write_at(kk + 1, A_STATUS, 32'h7FF);
      read_at(kk, A_STATUS);
    join
    if (!master.last_rdata[ST_LATE]) $fatal(1, "read saw a later write");
    expect_read(A_STATUS, 0);

    // A read and a write of the sequencer's space in one clock
    kk = cyc + 4;
    fork
      write_at(kk, A_STAGE + 15'h0084, 32'h1234_5678);
      read_at(kk, A_STAGE + 15'h0084);
    join
    if (master.last_rdata != 32'h1234_5678) $fatal(1, "same-clock staging read gave %h", master.last_rdata);

    // A read of the sequencer's space behind an unfinished local write
    kk = cyc + 4;
    fork
      write_at(kk, A_IRQ_EN, 32'h0);
      read_at(kk + 1, A_COMMIT_LO);
    join
    $display("same-clock accesses checked");
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================
  bit traffic_done;

  // Playback and the scenario RAM are left to the sequencer testbench, whose
  // model follows them. Here they would start playback behind this model.
  function automatic bit [14:0] random_address();
    int pick = $urandom_range(0, 99);
    bit [14:0] address;
    if (pick < 22) return A_STAGE + 15'($urandom_range(0, 191) * 4);
    if (pick < 27) return 15'h1300 + 15'($urandom_range(0, 63) * 4);
    if (pick < 38) return A_COMMIT_LO + 15'($urandom_range(0, 3) * 4);
    if (pick < 58) return A_OUT + 15'($urandom_range(0, 31) * 4);
    if (pick < 75) return 15'($urandom_range(0, 15) * 4);
    if (pick < 88) return A_STATUS + 15'($urandom_range(0, 2) * 4);
    do address = 15'($urandom); while (regs_model::playback_address(address & 15'h7FFC));
    return address;
  endfunction

  function automatic bit [31:0] random_data(bit [14:0] addr);
    int pick = $urandom_range(0, 9);
    if (addr[14:6] == 9'h004 || addr[14:6] == 9'h005) begin
      if (addr[5:0] == 6'h08) begin
        bit [3:0] exponent = 4'($urandom_range(0, 15));
        bit [15:0] mantissa = (pick < 5) ? 16'($urandom_range(0, 16)) : 16'($urandom);
        return {12'($urandom), exponent, mantissa};
      end
    end
    if (addr == A_STATUS || addr == A_CLAMP) return (pick < 5) ? 32'($urandom) : 32'h0;
    return $urandom;
  endfunction

  task automatic random_writes(int n);
    int my_epoch = master.epoch;
    for (int i = 0; i < n && my_epoch == master.epoch; i++) begin
      int pick = $urandom_range(0, 99);
      int aw_delay = $urandom_range(0, 3);
      int w_delay = $urandom_range(0, 3);
      bit [3:0] strb = ($urandom_range(0, 19) == 0) ? 4'($urandom) : 4'hF;
      if (pick < 8) begin
        bit [63:0] t = 64'(4 * cyc + $urandom_range(60, 300));
        if ($urandom_range(0, 9) == 0) t = $urandom;
        axi_write(A_COMMIT_LO, t[31:0], 4'hF, aw_delay, w_delay);
        axi_write(A_COMMIT_HI, t[63:32], 4'hF, w_delay, aw_delay);
        axi_write(A_COMMIT_CTRL, 32'($urandom_range(0, 4095)), 4'hF, aw_delay, w_delay);
      end else if (pick < 11) begin
        axi_write(A_COMMIT_CTRL, 32'h8000_0000 | 32'($urandom_range(0, 4095)), 4'hF, aw_delay,
                  w_delay);
      end else begin
        bit [14:0] addr = random_address();
        axi_write(addr, random_data(addr), strb, aw_delay, w_delay);
      end
      if ($urandom_range(0, 3) == 0) wait_clocks($urandom_range(1, 6));
    end
  endtask

  task automatic random_reads(int n);
    int my_epoch = master.epoch;
    for (int i = 0; i < n && my_epoch == master.epoch; i++) begin
      bit [14:0] addr = random_address();
      if ($urandom_range(0, 7) == 0) addr = A_SEQ_STATE;
      if ($urandom_range(0, 9) == 0) addr = A_COUNT_LO + 15'($urandom_range(0, 1) * 4);
      axi_read(addr, $urandom_range(0, 3));
      if ($urandom_range(0, 3) == 0) wait_clocks($urandom_range(1, 6));
    end
  endtask

  task automatic random_events();
    while (!traffic_done) begin
      @(posedge clk);
      tc_clamp_ev <= ($urandom_range(0, 30) == 0) ? 12'(1 << $urandom_range(0, 11)) : 12'h0;
      comb_sat_ev <= ($urandom_range(0, 40) == 0) ? 2'($urandom_range(1, 3)) : 2'b00;
      if ($urandom_range(0, 150) == 0) begin
        #(0.2 + 0.01 * $urandom_range(0, 180));
        trigger = ~trigger;
      end
    end
    tc_clamp_ev <= '0;
    comb_sat_ev <= '0;
  endtask

  task automatic random_phase(int n, bit with_reset);
    traffic_done = 1'b0;
    master.bready_percent = $urandom_range(30, 100);
    master.rready_percent = $urandom_range(30, 100);
    fork
      begin
        fork
          random_writes(n);
          random_reads(n);
        join
        traffic_done = 1'b1;
      end
      random_events();
      begin
        if (with_reset) begin
          wait_clocks($urandom_range(200, 2000));
          if (!traffic_done) begin
            apply_reset(0.05 * $urandom_range(1, 40), $urandom_range(2, 5));
            $display("reset during traffic at %0t", $time);
          end
        end
      end
    join
    master.bready_percent = 100;
    master.rready_percent = 100;
    while (exp_writes.size() > 0 || exp_reads.size() > 0) @(posedge clk);
  endtask

  // ==========================================================================
  // Sequence of tests
  // ==========================================================================
  int accepted_before;
  int late_before;
  int busy_before;
  int dropped_before;

  initial begin
    model = new(BUILD, FARROW_W, FARROW_M, SEED0, SEED1);
    master = new(axi);
    fork
      master.run();
    join_none
    reset_expected_settings();
    repeat (3) @(posedge clk);
    apply_reset(0.3, 3);

    test_reset_values();
    test_status();
    test_count();
    test_trigger();
    test_refusals();
    test_commits();
    test_same_clock();

    // Trigger held high through a reset is not an edge
    #0.5 trigger = 1'b1;
    apply_reset(0.4, 4);
    wait_clocks(8);
    expect_read(A_STATUS, 0);
    expect_read(A_TRIG_LO, 0);
    #0.5 trigger = 1'b0;

    accepted_before = model.accepted_commits;
    late_before = model.late_commits;
    busy_before = model.busy_commits;
    dropped_before = model.dropped_commits;
    for (int round = 0; round < 4; round++) begin
      random_phase(RANDOM_TRANSFERS, round < 2);
      test_count();
      $display("random round %0d: %0d accepted, %0d late, %0d busy, %0d dropped", round,
               model.accepted_commits, model.late_commits, model.busy_commits,
               model.dropped_commits);
    end
    if (model.accepted_commits == accepted_before || model.late_commits == late_before ||
        model.busy_commits == busy_before || model.dropped_commits == dropped_before)
      $fatal(1, "random traffic missed a commit outcome");

    // Reset in the middle of a transfer
    fork
      axi_write(A_STAGE + 15'h0010, 32'hDEAD_BEEF, 4'hF, 1, 0);
      axi_read(A_STAGE + 15'h0014, 0);
      begin
        while (host_wr_valid !== 1'b1) @(posedge clk);
        apply_reset(1.3, 3);
      end
    join
    expect_read(A_STAGE + 15'h0010, 0);
    wait_clocks(10);

    $display("writes %0d, reads %0d, applies %0d, trigger pulses %0d, irq checks %0d",
             writes_checked, reads_checked, applies_checked, trig_pulses_checked, irq_checks);
    if (writes_checked < 1000 || reads_checked < 1000 || applies_checked < 10 ||
        irq_checks < 1000)
      $fatal(1, "too little was checked");
    $display("TEST PASSED tb_regs");
    $finish;
  end

endmodule
