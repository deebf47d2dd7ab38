// ============================================================================
// tb_seq.sv  Unit testbench of commits and scenario playback
// ============================================================================

`timescale 1ns / 1ps

module tb_seq;
  import tb_seq_pkg::*;
  import tb_regs_pkg::tb_axi_master;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam longint WATCHDOG_CLOCKS = 1_500_000;
  localparam int RAM_READ_BOUND = 32;
  localparam int EVENT_GRACE = 8;

  // ==========================================================================
  // Clock, reset and the device
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.111 clk = ~clk;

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
  logic [TAPS*FIELD_WIDTH-1:0] seq_pend_fields;
  logic [TAPS-1:0] seq_pend_mask;
  logic seq_pend_valid;
  logic seq_apply;
  logic [1:0] seq_apply_lane;

  hce_regs u_regs (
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
      .tc_clamp_ev      (12'd0),
      .comb_sat_ev      (2'd0),
      .comb_sat_i       (64'd0),
      .comb_sat_q       (64'd0),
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

  // ==========================================================================
  // Clock index and watchdog
  // ==========================================================================
  // k is the clock of the edge being sampled, 4k being the count seen there
  seq_model model;
  longint k_now = -1;
  longint clocks = 0;

  always @(posedge clk) begin
    clocks++;
    if (clocks > WATCHDOG_CLOCKS) $fatal(1, "watchdog: %0d clocks", clocks);
    k_now = (rst_n === 1'b1) ? longint'(regs_count >> 2) : -1;
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================
  // The host port carries the requests of clock m in clock m, sampled at
  // E(m + 1). The model takes clock m at E(m + 3), once a trigger start of
  // output clock m is known, and the answers of clock m arrive in clock
  // m + 3 for a write and m + 4 for a register read.
  typedef struct {
    bit        wr;
    bit [14:0] wr_addr;
    bit [31:0] wr_data;
    bit        rd;
    bit [14:0] rd_addr;
  } slot_t;

  typedef struct {
    int       resp;
    bit [4:0] flags;
    bit [14:0] addr;
  } write_exp_t;

  typedef struct {
    bit        check;
    bit [31:0] data;
    bit [14:0] addr;
  } read_exp_t;

  typedef struct {
    int     bit_index;
    longint k;
  } pulse_t;

  slot_t slots[longint];
  write_exp_t write_exp[longint];
  read_exp_t read_exp[longint];
  read_exp_t ram_exp[$];
  longint trig_start_k = -100;
  bit [63:0] trig_start_time;
  longint trig_edge_k = -100;
  pulse_t seen[$];
  int expected_bresp[$];
  bit check_state = 1'b0;

  int applies_checked;
  int events_checked;
  int host_writes_checked;
  int host_reads_checked;
  int ram_reads_checked;
  int ram_read_worst;

  function automatic void fail(string text);
    $fatal(1, "E(%0d): %s", k_now, text);
  endfunction

  function automatic void take_clock(longint m);
    slot_t sl;
    write_exp_t we;
    read_exp_t re;
    if (trig_start_k == m) model.trigger(m, trig_start_time);
    model.clock_events(m);
    if (!slots.exists(m)) return;
    sl = slots[m];
    slots.delete(m);
    if (sl.wr) begin
      we.addr = sl.wr_addr;
      we.resp = model.write(m, sl.wr_addr, sl.wr_data, we.flags);
      write_exp[m] = we;
      expected_bresp.push_back(we.resp);
    end
    if (sl.rd) begin
      re.addr  = sl.rd_addr;
      re.check = 1'b0;
      re.data  = '0;
      if (sl.rd_addr >= A_SCEN) begin
        int rec = (sl.rd_addr - A_SCEN) / 64;
        int word = (sl.rd_addr % 64) / 4;
        re.check = model.ram_known[rec][word];
        re.data  = model.ram[rec][word];
        ram_exp.push_back(re);
      end else begin
        if (sl.rd_addr == A_START_LO || sl.rd_addr == A_START_HI) begin
          re.check = 1'b1;
          re.data  = (sl.rd_addr == A_START_LO) ? model.start_time[31:0] : model.start_time[63:32];
        end else if (sl.rd_addr == A_SEQ_STATE) begin
          re.check = 1'b1;
          re.data  = model.seq_state(m);
        end
        read_exp[m] = re;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1 && model != null && k_now >= 1) begin
      slot_t sl;
      longint m;

      // Requests of the clock before this edge
      m = longint'(host_count >> 2);
      if (m != k_now - 1) fail($sformatf("host count %0d", host_count));
      sl.wr = host_wr_valid;
      sl.wr_addr = host_wr_addr;
      sl.wr_data = host_wr_data;
      sl.rd = host_rd_valid;
      sl.rd_addr = host_rd_addr;
      if (sl.wr || sl.rd) slots[m] = sl;

      // A trigger seen at E(t) starts armed playback at output clock t + 1
      if (regs_trig === 1'b1) begin
        if (regs_trig_time !== 64'(4 * trig_edge_k))
          fail($sformatf("trigger time %0d for an edge at E(%0d)", regs_trig_time, trig_edge_k));
        trig_start_k = k_now - 2;
        trig_start_time = regs_trig_time;
      end

      if (k_now >= 3) take_clock(k_now - 3);

      // Write answers of clock k_now - 4
      if (write_exp.exists(k_now - 4)) begin
        write_exp_t we;
        bit [4:0] flags;
        we = write_exp[k_now-4];
        flags = {host_wr_bank_free, host_wr_prog_err, host_wr_busy, host_wr_late};
        write_exp.delete(k_now - 4);
        if (host_wr_err !== (we.resp == SLVERR) || flags !== we.flags)
          fail($sformatf(
               "write %h answered err %b flags %b, expected %0d %b",
               we.addr,
               host_wr_err,
               flags,
               we.resp,
               we.flags
               ));
        host_writes_checked++;
      end

      // Register read answers of clock k_now - 5
      if (read_exp.exists(k_now - 5)) begin
        read_exp_t re;
        re = read_exp[k_now-5];
        read_exp.delete(k_now - 5);
        if (re.check &&
            (host_rd_err !== 1'b0 || host_rd_data !== re.data))
          fail($sformatf("read %h gave %h, expected %h", re.addr, host_rd_data, re.data));
        host_reads_checked++;
      end

      if (host_ram_done === 1'b1) begin
        read_exp_t re;
        if (ram_exp.size() == 0) fail("RAM read answer with no read");
        re = ram_exp.pop_front();
        if (re.check && host_ram_data !== re.data)
          fail($sformatf("RAM read %h gave %h, expected %h", re.addr, host_ram_data, re.data));
        ram_reads_checked++;
      end

      check_apply();
      collect_pulses();
      match_events();
    end
  end

  // --------------------------------------------------------------------------
  // Commit check at the exact clock and lane
  // --------------------------------------------------------------------------
  function automatic void check_apply();
    int first = -1;
    foreach (model.applies[i]) begin
      if (first < 0 || model.applies[i].edge_k < model.applies[first].edge_k) first = i;
    end
    if (seq_apply === 1'b1) begin
      apply_t ap;
      if (first < 0) fail("apply with no commit expected");
      ap = model.applies[first];
      if (ap.edge_k != k_now) fail($sformatf("apply, expected at E(%0d)", ap.edge_k));
      if (seq_apply_lane !== ap.lane || seq_pend_mask !== ap.mask || seq_pend_valid !== 1'b1)
        fail($sformatf(
             "apply lane %0d mask %h, expected lane %0d mask %h",
             seq_apply_lane,
             seq_pend_mask,
             ap.lane,
             ap.mask
             ));
      for (int t = 0; t < TAPS; t++) begin
        if (ap.mask[t] && seq_pend_fields[t*FIELD_WIDTH+:FIELD_WIDTH] !== ap.fields[t])
          fail($sformatf("apply fields of tap %0d", t));
      end
      model.applies.delete(first);
      applies_checked++;
    end else if (first >= 0 && model.applies[first].edge_k <= k_now) begin
      fail($sformatf("commit expected at E(%0d) not applied", model.applies[first].edge_k));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Flag events in their windows
  // --------------------------------------------------------------------------
  function automatic void collect_pulses();
    logic [10:0] ev = '0;
    ev[ST_LATE] = seq_ev_late;
    ev[ST_PROG_ERR] = seq_ev_prog_err;
    ev[ST_UNDERRUN] = seq_ev_underrun;
    ev[ST_COMMIT] = seq_ev_commit;
    ev[ST_BANK0_FREE] = seq_ev_bank0_free;
    ev[ST_BANK1_FREE] = seq_ev_bank1_free;
    ev[ST_PLAY_END] = seq_ev_play_end;
    for (int b = 0; b < 11; b++) begin
      if (ev[b] === 1'b1) begin
        pulse_t p;
        p.bit_index = b;
        p.k = k_now;
        seen.push_back(p);
      end else if (ev[b] !== 1'b0) begin
        fail($sformatf("event %0d unknown", b));
      end
    end
  endfunction

  function automatic void match_events();
    pulse_t kept[$];
    event_t left[$];
    foreach (seen[i]) begin
      int best = -1;
      foreach (model.events[j]) begin
        if (model.events[j].bit_index == seen[i].bit_index && model.events[j].lo <= seen[i].k &&
            seen[i].k <= model.events[j].hi) begin
          if (best < 0 || model.events[j].hi < model.events[best].hi) best = j;
        end
      end
      if (best >= 0) begin
        model.events.delete(best);
        events_checked++;
      end else if (seen[i].k + EVENT_GRACE < k_now) begin
        fail($sformatf("event %0d at E(%0d) not expected", seen[i].bit_index, seen[i].k));
      end else begin
        kept.push_back(seen[i]);
      end
    end
    seen = kept;
    foreach (model.events[j]) begin
      if (model.events[j].hi + 1 < k_now) begin
        if (!model.events[j].optional)
          fail($sformatf(
               "event %0d expected in E(%0d) to E(%0d) missing",
               model.events[j].bit_index,
               model.events[j].lo,
               model.events[j].hi
               ));
      end else begin
        left.push_back(model.events[j]);
      end
    end
    model.events = left;
  endfunction

  // ==========================================================================
  // Trigger
  // ==========================================================================

  // Driven just after an edge, so the first synchronizer flop takes it at the
  // next one
  task automatic pulse_trigger();
    @(posedge clk);
    #0.3;
    trigger = 1'b1;
    @(posedge clk);
    trig_edge_k = longint'(regs_count >> 2);
    repeat (3) @(posedge clk);
    #0.3;
    trigger = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // ==========================================================================
  // AXI4-Lite master
  // ==========================================================================
  longint last_write_k;
  longint read_accept_k;
  bit read_is_ram;

  function automatic bit sequencer_address(bit [14:0] a);
    return (a >= 15'h0200 && a < 15'h0210) || (a >= 15'h0300 && a < 15'h0318) ||
        (a >= 15'h1000 && a < 15'h1300) || a >= 15'h4000;
  endfunction

  bit aw_seen;
  bit w_seen;
  bit [14:0] aw_addr_seen;

  always @(posedge clk) begin
    int latency;
    if (rst_n === 1'b1 && k_now >= 0) begin
      if (axi.awvalid && axi.awready) begin
        aw_seen = 1'b1;
        aw_addr_seen = axi.awaddr;
      end
      if (axi.wvalid && axi.wready) w_seen = 1'b1;
      if (aw_seen && w_seen) begin
        last_write_k = k_now;
        aw_seen = 1'b0;
        w_seen = 1'b0;
      end
      if (axi.arvalid && axi.arready) begin
        read_accept_k = k_now;
        read_is_ram   = (axi.araddr >= A_SCEN);
      end
      if (axi.rvalid && axi.rready) begin
        if (read_is_ram) begin
          latency = int'(k_now - read_accept_k);
          if (latency > RAM_READ_BOUND)
            fail($sformatf("RAM read answered %0d clocks after its address", latency));
          if (latency > ram_read_worst) ram_read_worst = latency;
        end
      end
    end
  end

  // A write to the sequencer is checked against the model when its host
  // port answer arrives, and its response against that answer.
  task automatic axi_write(bit [14:0] addr, bit [31:0] data, int max_delay = 1);
    bit done;
    master.write(addr, data, 4'hF, $urandom_range(0, max_delay), $urandom_range(0, max_delay),
                 done);
    if (!done) return;
    if (sequencer_address(addr)) begin
      int resp;
      if (expected_bresp.size() == 0)
        fail($sformatf("write %h answered before the sequencer", addr));
      resp = expected_bresp.pop_front();
      if (master.last_bresp != 2'(resp))
        fail($sformatf("write %h response %0d, expected %0d", addr, master.last_bresp, resp));
    end
  endtask

  task automatic axi_read(bit [14:0] addr, int max_delay = 1);
    bit done;
    master.read(addr, $urandom_range(0, max_delay), done);
  endtask

  task automatic expect_write(bit [14:0] addr, bit [31:0] data, int resp);
    axi_write(addr, data);
    if (master.last_bresp != 2'(resp))
      fail($sformatf("write %h <- %h answered %0d, test expects %0d", addr, data, master.last_bresp, resp
           ));
  endtask

  task automatic expect_state(bit [31:0] value);
    check_state = 1'b1;
    axi_read(A_SEQ_STATE);
    check_state = 1'b0;
    if (master.last_rdata != value) fail($sformatf("SEQ_STATE %h, test expects %h", master.last_rdata, value));
  endtask

  task automatic wait_clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  // Writes planned at an exact acceptance clock
  task automatic write_at(longint kk, bit [14:0] addr, bit [31:0] data);
    bit ready;
    if (longint'(regs_count >> 2) >= kk - 1)
      fail($sformatf("write planned at E(%0d) too late", kk));
    do @(posedge clk); while (longint'(regs_count >> 2) != kk - 1);
    master.write_now(addr, data, 4'hF, ready);
    if (!ready) fail("write channel busy");
    if (last_write_k != kk)
      fail($sformatf("write accepted at E(%0d), planned E(%0d)", last_write_k, kk));
    if (sequencer_address(addr)) begin
      int resp = expected_bresp.pop_front();
      if (master.last_bresp != 2'(resp)) fail($sformatf("write %h response %0d", addr, master.last_bresp));
    end
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  task automatic apply_reset(real offset);
    #(offset);
    master.abandon();
    rst_n = 1'b0;
    model.reset();
    seen.delete();
    expected_bresp.delete();
    slots.delete();
    write_exp.delete();
    read_exp.delete();
    ram_exp.delete();
    trig_start_k = -100;
    aw_seen = 1'b0;
    w_seen = 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // ==========================================================================
  // Scenario building
  // ==========================================================================
  typedef struct {record_t records[$];} group_build_t;

  group_build_t scenario[$];

  function automatic record_t random_record(int tap);
    record_t r;
    for (int w = 0; w < WORDS; w++) r[w] = $urandom & word_mask(w);
    r[0][30] = 1'b0;
    r[0][31] = 1'b0;
    r[0][19:16] = 4'(tap);
    return r;
  endfunction

  // A group of taps whose last record carries the flags and the time offset
  function automatic group_build_t make_group(int taps[$], bit [63:0] offset,
                                              bit last_scenario = 1'b0);
    group_build_t g;
    foreach (taps[i]) g.records.push_back(random_record(taps[i]));
    g.records[$][0][30] = 1'b1;
    g.records[$][0][31] = last_scenario;
    g.records[$][14] = offset[31:0];
    g.records[$][15] = offset[63:32];
    return g;
  endfunction

  function automatic group_build_t random_group(bit [63:0] offset, int size_max = 4);
    int taps[$];
    int size = $urandom_range(1, size_max);
    for (int i = 0; i < size; i++) taps.push_back($urandom_range(0, 13));
    return make_group(taps, offset);
  endfunction

  task automatic write_record(int bank, int rec, record_t r, int max_delay = 0);
    for (int w = 0; w < WORDS; w++) begin
      axi_write(A_SCEN + 15'((bank * BANK_RECORDS + rec) * 64 + w * 4), r[w], max_delay);
    end
  endtask

  // Groups first_group onward into a bank, returning the groups taken
  task automatic load_bank(int bank, int first_group, int record_limit, output int taken,
                           input bit arm = 1'b1, input int max_delay = 0);
    int rec = 0;
    taken = 0;
    while (first_group + taken < scenario.size() &&
           rec + scenario[first_group+taken].records.size() <= record_limit) begin
      foreach (scenario[first_group+taken].records[i]) begin
        write_record(bank, rec, scenario[first_group+taken].records[i], max_delay);
        rec++;
      end
      taken++;
    end
    if (arm) expect_write(bank ? A_BANK1_ARM : A_BANK0_ARM, 32'(rec), OKAY);
  endtask

  task automatic wait_quiet(int settle = 20);
    while (model.state != PLAY_IDLE || model.group.valid || model.applies.size() != 0 ||
           model.events.size() != 0 || seen.size() != 0)
      @(posedge clk);
    wait_clocks(settle);
  endtask

  task automatic clear_status();
    axi_write(A_STATUS, 32'h7FF);
  endtask

  // Plays the scenario through both banks, refilling each as it returns
  task automatic play_scenario(int bank_records, bit use_trigger = 1'b0, int max_delay = 0);
    int next = 0;
    int taken;
    int bank = 0;
    load_bank(0, next, bank_records, taken, 1'b1, max_delay);
    next += taken;
    if (next < scenario.size()) begin
      load_bank(1, next, bank_records, taken, 1'b1, max_delay);
      next += taken;
    end
    if (use_trigger) begin
      expect_write(A_PLAY_CTRL, 32'h2, OKAY);
      wait_clocks($urandom_range(5, 40));
      pulse_trigger();
    end else begin
      expect_write(A_PLAY_CTRL, 32'h1, OKAY);
    end
    while (next < scenario.size() && model.state != PLAY_IDLE) begin
      while (model.owned[bank] && model.state != PLAY_IDLE) @(posedge clk);
      if (model.state == PLAY_IDLE) break;
      load_bank(bank, next, bank_records, taken, 1'b1, max_delay);
      next += taken;
      bank = 1 - bank;
    end
    wait_quiet();

    // A bank armed after playback ended is handed back
    expect_write(A_PLAY_CTRL, 32'h4, OKAY);
    wait_quiet();
  endtask

  // ==========================================================================
  // Directed tests
  // ==========================================================================
  // Group times below are offsets from S0 in samples, chosen against the
  // limit rule: a group is late when it is below the previous completion
  // plus S_MIN.
  task automatic test_basic();
    int taken;
    scenario.delete();
    scenario.push_back(make_group('{3}, 200));
    scenario.push_back(make_group('{0, 5, 11, 5}, 200 + S_MIN));
    scenario.push_back(make_group('{1, 2, 3, 4, 6, 7, 8, 9, 10, 11, 0, 12}, 1001));
    scenario.push_back(make_group('{7}, 1500, 1'b1));
    load_bank(0, 0, BANK_RECORDS, taken);
    expect_state(32'h10);
    expect_write(A_PLAY_CTRL, 32'h1, OKAY);
    expect_state(32'h14);
    axi_read(A_START_LO);
    wait_quiet();
    expect_state(32'h0);
    if (model.play_ends != 1 || model.groups_applied != 4) fail("basic scenario outcome");
    $display("basic playback checked");
  endtask

  task automatic test_spacing();
    int taken;
    int late_before = model.groups_late;
    scenario.delete();
    scenario.push_back(make_group('{0}, 300));
    scenario.push_back(make_group('{1}, 300 + S_MIN));
    scenario.push_back(make_group('{2}, 300 + 2 * S_MIN - 1));
    scenario.push_back(make_group('{3}, 300 + 3 * S_MIN + 50));
    scenario.push_back(make_group('{4}, 300 + 4 * S_MIN + 40));
    scenario.push_back(make_group('{5}, 300 + 5 * S_MIN + 100, 1'b1));
    load_bank(0, 0, BANK_RECORDS, taken);
    expect_write(A_PLAY_CTRL, 32'h1, OKAY);
    wait_quiet();
    if (model.groups_late - late_before != 2) fail("spacing lateness count");
    $display("group spacing at S_MIN and S_MIN - 1 checked");
  endtask

  task automatic test_late_chain();
    int taken;
    int late_before = model.groups_late;
    scenario.delete();
    // 200 sets the limit to 328, 250 is late and grows it to 456, 400 is
    // above 250 + S_MIN and still late
    scenario.push_back(make_group('{0}, 200));
    scenario.push_back(make_group('{1}, 250));
    scenario.push_back(make_group('{2}, 400));
    scenario.push_back(make_group('{3}, 700, 1'b1));
    load_bank(0, 0, BANK_RECORDS, taken);
    expect_write(A_PLAY_CTRL, 32'h1, OKAY);
    wait_quiet();
    if (model.groups_late - late_before != 2) fail("late chain count");

    // A late last group of the scenario still ends playback
    scenario.delete();
    scenario.push_back(make_group('{0}, 500));
    scenario.push_back(make_group('{4, 5}, 520, 1'b1));
    load_bank(0, 0, BANK_RECORDS, taken);
    expect_write(A_PLAY_CTRL, 32'h1, OKAY);
    wait_quiet();
    if (model.groups_late - late_before != 3) fail("late last group");

    // A late last group of a bank with the next bank not armed underruns
    scenario.delete();
    scenario.push_back(make_group('{0}, 500));
    scenario.push_back(make_group('{1}, 510));
    load_bank(0, 0, BANK_RECORDS, taken);
    expect_write(A_PLAY_CTRL, 32'h1, OKAY);
    wait_quiet();
    if (model.underruns != 1) fail("late end of bank underrun");
    $display("late groups and the growing limit checked");
  endtask

  // Offsets below zero wrap to times before S0, so those groups are late.
  // Their sums carry through the all-ones upper chunks of the offset.
  task automatic test_time_carries();
    int taken;
    int late_before = model.groups_late;
    int play_ends_before = model.play_ends;
    scenario.delete();
    scenario.push_back(make_group('{0}, 64'hFFFF_FFFF_FFFF_FF00));
    scenario.push_back(make_group('{1}, 64'hFFFF_FFFF_FFFF_FFFF));
    scenario.push_back(make_group('{2}, 64'h0000_0000_0000_FFFF));
    scenario.push_back(make_group('{3}, 64'h0000_0000_0001_0100, 1'b1));
    load_bank(0, 0, BANK_RECORDS, taken);
    expect_write(A_PLAY_CTRL, 32'h1, OKAY);
    wait_quiet();
    if (model.groups_late - late_before != 2) fail("late count of the wrapped groups");
    if (model.play_ends != play_ends_before + 1) fail("end of the wrapped scenario");
    $display("group times carried across the time chunks checked");
  endtask

  task automatic test_swaps(int groups, int spacing, int bank_records, int size_max,
                            bit expect_underrun);
    int under_before = model.underruns;
    int swaps_before = model.swaps;
    scenario.delete();
    for (int g = 0; g < groups; g++) begin
      group_build_t b = random_group(64'(600 + g * spacing + $urandom_range(0, 3)), size_max);
      if (g == groups - 1) b.records[$][0][31] = 1'b1;
      scenario.push_back(b);
    end
    play_scenario(bank_records);
    if (expect_underrun && model.underruns == under_before) fail("no underrun");
    if (!expect_underrun && model.underruns != under_before) fail("underrun");
    $display("%0d bank swaps at spacing %0d checked, underrun %0d", model.swaps - swaps_before,
             spacing, model.underruns - under_before);
  endtask

  task automatic test_refusals();
    int taken;
    record_t r;
    clear_status();

    // Arming checks
    scenario.delete();
    scenario.push_back(make_group('{0, 1}, 400));
    scenario.push_back(make_group('{2}, 800, 1'b1));
    load_bank(0, 0, BANK_RECORDS, taken, 1'b0);
    expect_write(A_BANK0_ARM, 32'd0, SLVERR);
    expect_write(A_BANK0_ARM, 32'd129, SLVERR);
    expect_write(A_BANK0_ARM, 32'd1, SLVERR);
    expect_write(A_SCEN + 15'(3 * 64), 32'h0001_0000, OKAY);
    expect_write(A_BANK0_ARM, 32'd4, SLVERR);
    expect_write(A_BANK1_ARM, 32'd1, SLVERR);
    expect_write(A_PLAY_CTRL, 32'h1, SLVERR);
    expect_write(A_PLAY_CTRL, 32'h2, SLVERR);
    expect_write(A_BANK0_ARM, 32'd3, OKAY);
    expect_write(A_BANK0_ARM, 32'd3, SLVERR);
    expect_write(A_SCEN + 15'h0004, 32'h1234, SLVERR);
    expect_write(A_SCEN + 15'(BANK_RECORDS * 64), 32'h5678, OKAY);

    // Start while a host commit is pending
    axi_write(A_COMMIT_LO, 32'(4 * (k_now + 400)));
    axi_write(A_COMMIT_HI, 32'h0);
    expect_write(A_COMMIT_CTRL, 32'h005, OKAY);
    expect_write(A_PLAY_CTRL, 32'h1, SLVERR);
    expect_write(A_PLAY_CTRL, 32'h2, SLVERR);
    expect_state(32'h11);
    wait_quiet();

    // Armed for the trigger: staging writes and host commits are refused
    expect_write(A_STAGE + 15'h0044, 32'hFFFF_FFFF, OKAY);
    expect_write(A_PLAY_CTRL, 32'h2, OKAY);
    expect_state(32'h12);
    expect_write(A_STAGE + 15'h0044, 32'h1, SLVERR);
    axi_write(A_COMMIT_LO, 32'(4 * (k_now + 400)));
    expect_write(A_COMMIT_CTRL, 32'h001, SLVERR);
    expect_write(A_PLAY_CTRL, 32'h1, SLVERR);
    expect_write(A_PLAY_CTRL, 32'h2, SLVERR);
    axi_read(A_STAGE + 15'h0044);
    if (master.last_rdata != 0) fail("staging not cleared by arming");
    pulse_trigger();
    expect_state(32'h14);
    expect_write(A_STAGE + 15'h0044, 32'h1, SLVERR);
    expect_write(A_COMMIT_CTRL, 32'h001, SLVERR);
    expect_write(A_PLAY_CTRL, 32'h1, SLVERR);
    axi_read(A_START_LO);
    axi_read(A_START_HI);
    pulse_trigger();
    wait_quiet();

    // Write-only playback registers read zero, START is read only
    axi_read(A_PLAY_CTRL);
    if (master.last_rresp != 0 || master.last_rdata != 0) fail("PLAY_CTRL read");
    axi_read(A_BANK1_ARM);
    if (master.last_rresp != 0 || master.last_rdata != 0) fail("BANK1_ARM read");
    expect_write(A_START_LO, 32'h1, SLVERR);
    expect_write(A_PLAY_CTRL, 32'h0, OKAY);
    $display("refusals checked");
  endtask

  task automatic test_trigger();
    int taken;
    // Trigger with nothing armed does nothing
    pulse_trigger();
    wait_clocks(10);
    expect_state(32'h0);
    scenario.delete();
    for (int g = 0; g < 6; g++) scenario.push_back(random_group(64'(200 + 1500 * g), 3));
    scenario[$].records[$][0][31] = 1'b1;
    play_scenario(6, 1'b1);
    if (model.start_time[1:0] != 0) fail("trigger start time");
    $display("trigger start checked");
  endtask

  task automatic test_stop();
    int taken;
    longint stop_k;
    // Stop inside and outside the lead of the pending group
    for (int round = 0; round < 8; round++) begin
      longint t0;
      scenario.delete();
      scenario.push_back(make_group('{0, 1}, 300));
      scenario.push_back(make_group('{2}, 600));
      scenario.push_back(make_group('{3}, 900, 1'b1));
      load_bank(0, 0, BANK_RECORDS, taken);
      write_at(k_now + 4, A_PLAY_CTRL, 32'h1);
      t0 = 4 * (k_now - 0);
      // The second group falls at S0 + 600, stop accepted so that the lead
      // ends just before or just after it
      stop_k = longint'(model.start_time >> 2) + 150 - 16 + (round - 4);
      write_at(stop_k, A_PLAY_CTRL, 32'h4);
      wait_quiet();
    end

    // Stop right after start, before the first group is fetched
    load_bank(0, 0, BANK_RECORDS, taken);
    expect_write(A_PLAY_CTRL, 32'h1, OKAY);
    expect_write(A_PLAY_CTRL, 32'h7, OKAY);
    wait_quiet();

    // Stop while armed for the trigger
    load_bank(0, 0, BANK_RECORDS, taken);
    load_bank(1, 0, BANK_RECORDS, taken);
    expect_write(A_PLAY_CTRL, 32'h2, OKAY);
    expect_state(32'h32);
    expect_write(A_PLAY_CTRL, 32'h6, OKAY);
    wait_quiet();
    expect_state(32'h0);
    $display("stop inside and outside the lead checked");
  endtask

  task automatic test_overflow();
    int taken;
    int taps  [$];
    for (int i = 0; i < 13; i++) taps.push_back(i % 12);
    scenario.delete();
    scenario.push_back(make_group('{0}, 300));
    scenario.push_back(make_group(taps, 700, 1'b1));
    load_bank(0, 0, BANK_RECORDS, taken);
    expect_write(A_PLAY_CTRL, 32'h1, OKAY);
    wait_quiet();
    // Too long as the first group
    scenario.delete();
    scenario.push_back(make_group(taps, 700, 1'b1));
    load_bank(0, 0, BANK_RECORDS, taken);
    expect_write(A_PLAY_CTRL, 32'h1, OKAY);
    wait_quiet();
    if (model.overflows != 2) fail("group overflow count");
    $display("group of 13 records checked");
  endtask

  // Host RAM reads of both banks while the scenario plays
  bit reader_run;
  task automatic ram_reader();
    while (reader_run) begin
      int rec = $urandom_range(0, 2 * BANK_RECORDS - 1);
      axi_read(A_SCEN + 15'(rec * 64 + $urandom_range(0, 15) * 4), 2);
    end
  endtask

  task automatic test_reads_during_playback();
    int spacing = 600;
    scenario.delete();
    for (int g = 0; g < 40; g++) begin
      group_build_t b = random_group(64'(600 + g * spacing), 12);
      if (g == 39) b.records[$][0][31] = 1'b1;
      scenario.push_back(b);
    end
    reader_run = 1'b1;
    master.rready_percent = 60;
    fork
      play_scenario(30);
      ram_reader();
      begin
        while (model.state == PLAY_IDLE) @(posedge clk);
        while (model.state != PLAY_IDLE) @(posedge clk);
        reader_run = 1'b0;
      end
    join
    master.rready_percent = 100;
    $display("RAM reads during playback checked, worst %0d clocks", ram_read_worst);
  endtask

  task automatic test_reset_mid_playback();
    int taken;
    scenario.delete();
    for (int g = 0; g < 8; g++) scenario.push_back(random_group(64'(300 + 200 * g), 3));
    load_bank(0, 0, BANK_RECORDS, taken);
    expect_write(A_PLAY_CTRL, 32'h1, OKAY);
    wait_clocks(300 + $urandom_range(0, 60));
    apply_reset(0.37);
    expect_state(32'h0);
    expect_write(A_BANK0_ARM, 32'd1, SLVERR);
    clear_status();
    $display("reset in mid-playback checked");
  endtask

  // The next bank armed exactly at the lead before the last completion of
  // the bank, and one clock later
  task automatic test_arm_lead();
    int taken;
    int under_before = model.underruns;
    int swaps_before = model.swaps;
    for (int late_arm = 0; late_arm < 2; late_arm++) begin
      longint start_k;
      longint done_k;
      scenario.delete();
      scenario.push_back(make_group('{1}, 800, 1'b1));
      load_bank(1, 0, BANK_RECORDS, taken, 1'b0);
      scenario.delete();
      scenario.push_back(make_group('{0}, 400));
      load_bank(0, 0, BANK_RECORDS, taken);
      start_k = longint'(regs_count >> 2) + 6;
      write_at(start_k, A_PLAY_CTRL, 32'h1);
      done_k = start_k + 100;
      write_at(done_k - 16 + late_arm, A_BANK1_ARM, 32'd1);
      wait_quiet();
    end
    if (model.underruns - under_before != 1 || model.swaps - swaps_before != 1)
      fail("arming at the lead");
    $display("next bank armed at the lead checked");
  endtask

  // Stops in the clocks around the end of the first fetch, with scenario RAM
  // reads right behind them. The fetch has the RAM port to itself, so it
  // stages the first group before a stop can find it inside the lead, and a
  // drain is counted here but not required.
  int drains_seen;
  always @(posedge clk) begin
    if (rst_n === 1'b1 && u_seq.u_play.stop_cmd && u_seq.u_play.stop_drain) drains_seen++;
  end

  // Clocks between a group entering the pending set and its own clock, and
  // between the start of a fetch and its staged group
  longint slack_least = 1000;
  longint fetch_start_k;
  longint fetch_most = 0;
  bit staged_seen = 1'b0;
  always @(posedge clk) begin
    if (rst_n === 1'b1 && k_now >= 0) begin
      if (u_seq.u_fetch.group_start) fetch_start_k = k_now;
      if (u_seq.u_fetch.staged_q && !staged_seen && !u_seq.u_fetch.group_overflow &&
          k_now - fetch_start_k > fetch_most)
        fetch_most = k_now - fetch_start_k;
      staged_seen = u_seq.u_fetch.staged_q;
      if (u_seq.transfer && !u_seq.group_late &&
          longint'(u_seq.group_time >> 2) - k_now < slack_least)
        slack_least = longint'(u_seq.group_time >> 2) - k_now;
    end
  end

  task automatic test_stop_drain();
    int taken;
    int taps  [$];
    for (int i = 0; i < 12; i++) taps.push_back(i);
    for (int round = 0; round < 72; round++) begin
      longint start_k;
      int reads = 2 + round % 5;
      int commit_gap = (round / 36) * 2;
      scenario.delete();
      scenario.push_back(make_group(taps, 64'(S_MIN + 2 * (round % 6))));
      scenario.push_back(make_group('{3}, 900, 1'b1));
      load_bank(0, 0, BANK_RECORDS, taken);
      axi_write(A_COMMIT_LO, 32'(4 * (longint'(regs_count >> 2) + 80)), 0);
      axi_write(A_COMMIT_HI, 32'h0, 0);
      start_k = longint'(regs_count >> 2) + 6;
      write_at(start_k, A_PLAY_CTRL, 32'h1);
      write_at(start_k + 14 + (round % 36) / 4, A_PLAY_CTRL, 32'h4);
      for (int i = 0; i < reads; i++) axi_read(A_SCEN + 15'(i * 64 + 64), 0);

      // A host commit in the clocks after the stop is held off as busy
      wait_clocks(commit_gap);
      axi_write(A_COMMIT_CTRL, 32'h1, 0);
      wait_quiet();
    end
    $display("stop during the first fetch checked, %0d drains", drains_seen);
  endtask

  // A write driven at a planned clock without waiting for an earlier one
  task automatic write_planned(longint kk, bit [14:0] addr, bit [31:0] data);
    bit ready;
    do @(posedge clk); while (longint'(regs_count >> 2) != kk - 1);
    master.write_now(addr, data, 4'hF, ready);
    if (!ready) fail("write channel busy");
  endtask

  // Stops one to four clocks after a start whose first group holds 12
  // records. That group completes no earlier than S0 + S_MIN, so every stop
  // drops it at once, and a scenario RAM write in the first clock after the
  // hold and a host commit behind it are accepted. The start and the stop
  // are written from two threads, because each write waits for its response.
  task automatic test_stop_after_start();
    int taken;
    int taps[$];
    int drains_before = drains_seen;
    for (int i = 0; i < 12; i++) taps.push_back(i);
    for (int round = 0; round < 8; round++) begin
      longint start_k;
      longint stop_k;
      scenario.delete();
      scenario.push_back(make_group(taps, 64'(S_MIN + 4 * round)));
      scenario.push_back(make_group('{3}, 900, 1'b1));
      load_bank(0, 0, BANK_RECORDS, taken);
      axi_write(A_COMMIT_LO, 32'(4 * (longint'(regs_count >> 2) + 80)), 0);
      axi_write(A_COMMIT_HI, 32'h0, 0);
      start_k = longint'(regs_count >> 2) + 6;
      stop_k  = start_k + 1 + round % 4;
      fork
        write_planned(start_k, A_PLAY_CTRL, 32'h1);
        write_planned(stop_k, A_PLAY_CTRL, 32'h4);
      join

      // Both answers are in before the hold ends
      wait_clocks(8);
      if (last_write_k != stop_k) fail($sformatf("stop accepted at E(%0d)", last_write_k));
      if (expected_bresp.size() < 2 || expected_bresp[0] != OKAY || expected_bresp[1] != OKAY)
        fail($sformatf("start or stop answered %p by the model, round %0d", expected_bresp, round));
      void'(expected_bresp.pop_front());
      void'(expected_bresp.pop_front());
      if (master.last_bresp != 2'(OKAY)) fail("stop not answered OKAY");

      // First clock after the hold
      write_at(stop_k + STOP_HOLD + 1, A_SCEN + 15'(8), scenario[0].records[0][2]);
      axi_write(A_COMMIT_CTRL, 32'h1, 0);
      wait_quiet();
    end
    if (drains_seen != drains_before) fail("a stop right after a start drained the first group");
    $display("stop right after a start checked");
  endtask

  task automatic test_random(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int groups = $urandom_range(5, 30);
      longint t = 200 + $urandom_range(0, 100);
      scenario.delete();
      for (int g = 0; g < groups; g++) begin
        scenario.push_back(random_group(64'(t), $urandom_range(1, 12)));
        t += $urandom_range(S_MIN - 40, 4 * S_MIN);
      end
      scenario[$].records[$][0][31] = ($urandom_range(0, 3) != 0);
      play_scenario($urandom_range(12, 40), $urandom_range(0, 1), $urandom_range(0, 2));
    end
    $display("random scenarios checked");
  endtask

  // ==========================================================================
  // Sequence of tests
  // ==========================================================================
  initial begin
    model = new();
    master = new(axi);
    fork
      master.run();
    join_none
    apply_reset(0.3);

    test_basic();
    test_spacing();
    test_late_chain();
    test_time_carries();
    test_refusals();
    test_trigger();
    test_stop();
    test_overflow();
    test_arm_lead();
    test_stop_drain();
    test_stop_after_start();
    test_swaps(40, 700, 4, 1, 1'b0);
    test_swaps(16, 140, 3, 2, 1'b1);
    test_reads_during_playback();
    test_reset_mid_playback();
    test_random(6);

    $display("applies %0d, events %0d, host writes %0d, RAM reads %0d, swaps %0d", applies_checked,
             events_checked, host_writes_checked, ram_reads_checked, model.swaps);
    $display("least slack of a group entering the pending set %0d clocks, longest fetch %0d clocks",
             slack_least, fetch_most);
    if (applies_checked < 100 || events_checked < 200 || ram_reads_checked < 50 || model.swaps < 10)
      fail("too little was checked");
    $display("TEST PASSED tb_seq");
    $finish;
  end

endmodule
