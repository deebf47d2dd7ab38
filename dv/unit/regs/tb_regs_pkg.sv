// ============================================================================
// tb_regs_pkg.sv  Register model and the shared AXI4-Lite master
// ============================================================================

interface tb_axi_if (
    input logic clk
);
  logic [14:0] awaddr = '0;
  logic        awvalid = 1'b0;
  logic        awready;
  logic [31:0] wdata = '0;
  logic [ 3:0] wstrb = '0;
  logic        wvalid = 1'b0;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready = 1'b1;
  logic [14:0] araddr = '0;
  logic        arvalid = 1'b0;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready = 1'b1;
endinterface

package tb_regs_pkg;

  // --------------------------------------------------------------------------
  // Constants from the interface specification
  // --------------------------------------------------------------------------
  localparam int TAPS = 12;
  localparam int WORDS = 16;
  localparam int OUTPUTS = 2;
  localparam int STATUS_BITS = 11;
  localparam int FIELD_WIDTH = 341;
  localparam int LEAD = 64;

  localparam int OKAY = 0;
  localparam int SLVERR = 2;

  localparam int ST_LATE = 0;
  localparam int ST_BUSY = 1;
  localparam int ST_PROG_ERR = 2;
  localparam int ST_CLAMP = 4;
  localparam int ST_SAT = 5;
  localparam int ST_TRIG = 6;
  localparam int ST_COMMIT = 7;

  localparam int FLAG_CLEAR = 0;
  localparam int FLAG_SET = 1;
  localparam int FLAG_UNKNOWN = 2;

  // Read results that are only known after the acceptance clock
  localparam int READ_NOW = 0;
  localparam int READ_SAT_I = 1;
  localparam int READ_SAT_Q = 2;

  // Setting kinds carried to the output check
  localparam int SET_FORMAT = 0;
  localparam int SET_ATTEN = 1;
  localparam int SET_NOISE = 2;
  localparam int SET_SEED = 3;
  localparam int SET_RESEED = 4;
  localparam int SET_SAT_CLEAR = 5;

  typedef struct {
    int      bit_index;
    longint  lo;
    longint  hi;
    bit      cleared;
    int      tag;
  } window_t;

  typedef struct {
    longint   k;
    int       kind;
    int       output_index;
    int       word;
    bit [31:0] value;
  } setting_t;

  typedef struct {
    longint            edge_k;
    bit [1:0]          lane;
    bit [TAPS-1:0]     mask;
    bit [FIELD_WIDTH-1:0] fields[TAPS];
    int                tag;
  } apply_t;

  // --------------------------------------------------------------------------
  // Register model
  // --------------------------------------------------------------------------
  class regs_model;

    bit [3:0]   build;
    bit [7:0]   farrow_w;
    bit [7:0]   farrow_m;
    bit [127:0] seed_reset[OUTPUTS];

    int         flag[STATUS_BITS];
    window_t    windows[$];
    bit [10:0]  irq_en;
    bit [11:0]  clamp;
    bit [31:0]  count_shadow;
    int         irq_at[longint];

    bit         format[OUTPUTS];
    bit [15:0]  atten[OUTPUTS];
    bit [19:0]  noise_level[OUTPUTS];
    bit [31:0]  seed[OUTPUTS][4];
    setting_t   settings[$];

    bit [63:0]  trig_old;
    bit [63:0]  trig_new;
    longint     trig_k;

    bit [31:0]  commit_lo;
    bit [31:0]  commit_hi;
    bit [31:0]  stage[TAPS][WORDS];
    bit         pend_live;
    bit [63:0]  pend_time;
    int         pend_tag;
    apply_t     applies[$];
    int         next_tag;

    int         accepted_commits;
    int         late_commits;
    int         busy_commits;
    int         dropped_commits;

    function new(bit [3:0] build, bit [7:0] farrow_w, bit [7:0] farrow_m, bit [127:0] seed0,
                 bit [127:0] seed1);
      this.build = build;
      this.farrow_w = farrow_w;
      this.farrow_m = farrow_m;
      seed_reset[0] = seed0;
      seed_reset[1] = seed1;
      reset();
    endfunction

    function void reset();
      foreach (flag[b]) flag[b] = FLAG_CLEAR;
      windows.delete();
      irq_en = '0;
      clamp = '0;
      count_shadow = '0;
      irq_at.delete();
      for (int o = 0; o < OUTPUTS; o++) begin
        format[o] = 1'b0;
        atten[o] = 16'h8000;
        noise_level[o] = '0;
        for (int w = 0; w < 4; w++) seed[o][w] = seed_reset[o][32*w+:32];
      end
      settings.delete();
      trig_old = '0;
      trig_new = '0;
      trig_k = -100;
      commit_lo = '0;
      commit_hi = '0;
      foreach (stage[t, w]) stage[t][w] = '0;
      pend_live = 1'b0;
      pend_time = '0;
      pend_tag = -1;
      applies.delete();
      next_tag = 0;
    endfunction

    // ------------------------------------------------------------------------
    // Flags
    // ------------------------------------------------------------------------
    // Windowed events open and resolve before the writes and reads of their
    // clock. A window that opens in the clock it is added is opened by its
    // caller.
    function void advance(longint k);
      window_t kept[$];
      foreach (windows[i]) begin
        if (k == windows[i].lo && flag[windows[i].bit_index] != FLAG_SET) begin
          flag[windows[i].bit_index] = FLAG_UNKNOWN;
        end
        if (k == windows[i].hi && !windows[i].cleared) begin
          flag[windows[i].bit_index] = FLAG_SET;
        end
        if (k <= windows[i].hi) kept.push_back(windows[i]);
      end
      windows = kept;
    endfunction

    function void add_window(int bit_index, longint lo, longint hi, int tag);
      window_t w;
      w.bit_index = bit_index;
      w.lo = lo;
      w.hi = hi;
      w.cleared = 1'b0;
      w.tag = tag;
      windows.push_back(w);
    endfunction

    function void drop_window(int tag);
      window_t kept[$];
      foreach (windows[i]) if (windows[i].tag != tag) kept.push_back(windows[i]);
      windows = kept;
    endfunction

    function void exact_events(bit [10:0] status_set, bit [11:0] clamp_set);
      for (int b = 0; b < STATUS_BITS; b++) if (status_set[b]) flag[b] = FLAG_SET;
      clamp |= clamp_set;
      if (clamp_set != 0) flag[ST_CLAMP] = FLAG_SET;
    endfunction

    function void clear_flags(longint k, bit [10:0] mask);
      for (int b = 0; b < STATUS_BITS; b++) begin
        if (mask[b]) begin
          bit open = 1'b0;
          foreach (windows[i]) begin
            if (windows[i].bit_index == b && windows[i].lo <= k && k < windows[i].hi) begin
              windows[i].cleared = 1'b1;
              open = 1'b1;
            end
          end
          flag[b] = open ? FLAG_UNKNOWN : FLAG_CLEAR;
        end
      end
    endfunction

    function void trigger(longint k);
      trig_old = trig_new;
      trig_new = 64'(4 * k);
      trig_k = k;
      add_window(ST_TRIG, k, k + 4, -1);
      if (flag[ST_TRIG] != FLAG_SET) flag[ST_TRIG] = FLAG_UNKNOWN;
    endfunction

    function void status_value(output bit [31:0] value, output bit [31:0] mask);
      value = '0;
      mask = '1;
      for (int b = 0; b < STATUS_BITS; b++) begin
        if (flag[b] == FLAG_SET) value[b] = 1'b1;
        if (flag[b] == FLAG_UNKNOWN) mask[b] = 1'b0;
      end
    endfunction

    // A flag raised by a write is set in the order of the write
    function void hold_flag(int b);
      flag[b] = FLAG_SET;
    endfunction

    // Interrupt level implied by the state after clock k, -1 when undecided
    function void record_irq(longint k);
      int level = 0;
      for (int b = 0; b < STATUS_BITS; b++) begin
        if (irq_en[b] && flag[b] == FLAG_SET) level = 1;
        else if (irq_en[b] && flag[b] != FLAG_CLEAR && level == 0) level = -1;
      end
      irq_at[k] = level;
    endfunction

    // ------------------------------------------------------------------------
    // Field packing per the record layout
    // ------------------------------------------------------------------------
    function bit [FIELD_WIDTH-1:0] pack(int tap);
      bit [FIELD_WIDTH-1:0] f;
      bit [19:0] offset0;
      bit [19:0] offset1;
      offset0 = stage[tap][10][19:0];
      offset1 = stage[tap][11][19:0];
      if (offset0 > 20'h80000) offset0 = 20'h80000;
      if (offset1 > 20'h80000) offset1 = 20'h80000;
      f = {
        stage[tap][12][31:16],
        stage[tap][12][15:0],
        offset1,
        offset0,
        stage[tap][9][15:0],
        stage[tap][8],
        stage[tap][7],
        stage[tap][6][31:16],
        stage[tap][6][15:0],
        stage[tap][5],
        stage[tap][4],
        stage[tap][3],
        stage[tap][2][20:0],
        stage[tap][1],
        stage[tap][0][8],
        stage[tap][0][6:0]
      };
      return f;
    endfunction

    // ------------------------------------------------------------------------
    // Address map
    // ------------------------------------------------------------------------
    static function bit [31:0] stage_mask(int word);
      case (word)
        0: return 32'hC00F_017F;
        2: return 32'h001F_FFFF;
        9: return 32'h0000_FFFF;
        10, 11: return 32'h000F_FFFF;
        default: return 32'hFFFF_FFFF;
      endcase
    endfunction

    static function bit noise_below_two(bit [19:0] level);
      longint mantissa = level[15:0];
      int exponent = level[19:16];
      return (mantissa != 0) && ((mantissa << exponent) < (longint'(1) << 13));
    endfunction

    static function bit playback_address(bit [14:0] a);
      return (a >= 15'h4000) || a == 15'h0300 || a == 15'h0304 || a == 15'h0308 ||
          a == 15'h0310 || a == 15'h0314;
    endfunction

    static function bit stage_address(bit [14:0] a);
      return a >= 15'h1000 && a <= 15'h12FC;
    endfunction

    // ------------------------------------------------------------------------
    // Write accepted at clock k
    // ------------------------------------------------------------------------
    function int write(longint k, bit [14:0] address, bit [31:0] data, bit [3:0] strb);
      bit [14:0] a = {address[14:2], 2'b00};
      if (strb != 4'hF) return SLVERR;

      if (a >= 15'h0100 && a < 15'h0180) begin
        int o = (a - 15'h0100) / 64;
        int offset = (a - 15'h0100) % 64;
        case (offset)
          'h00: begin
            format[o] = data[0];
            add_setting(k, SET_FORMAT, o, 0, data);
            return OKAY;
          end
          'h04: begin
            atten[o] = data[15:0];
            add_setting(k, SET_ATTEN, o, 0, data);
            return OKAY;
          end
          'h08: begin
            if (noise_below_two(data[19:0])) begin
              flag[ST_PROG_ERR] = FLAG_SET;
              return SLVERR;
            end
            noise_level[o] = data[19:0];
            add_setting(k, SET_NOISE, o, 0, data);
            return OKAY;
          end
          'h0C: begin
            if (data[0]) add_setting(k, SET_RESEED, o, 0, data);
            return OKAY;
          end
          'h10, 'h14, 'h18, 'h1C: begin
            seed[o][(offset-'h10)/4] = data;
            add_setting(k, SET_SEED, o, (offset - 'h10) / 4, data);
            return OKAY;
          end
          'h28: begin
            if (data[0]) add_setting(k, SET_SAT_CLEAR, o, 0, data);
            return OKAY;
          end
          default: return SLVERR;
        endcase
      end

      case (a)
        15'h0020: begin
          clear_flags(k, data[10:0]);
          return OKAY;
        end
        15'h0024: begin
          irq_en = data[10:0];
          return OKAY;
        end
        15'h0028: begin
          clamp &= ~data[11:0];
          return OKAY;
        end
        15'h0200: begin
          commit_lo = data;
          return OKAY;
        end
        15'h0204: begin
          commit_hi = data;
          return OKAY;
        end
        15'h0208: return commit_ctrl(k, data);
        default: ;
      endcase

      if (stage_address(a)) begin
        int tap = (a - 15'h1000) / 64;
        int word = ((a - 15'h1000) % 64) / 4;
        stage[tap][word] = data & stage_mask(word);
        return OKAY;
      end
      if (playback_address(a)) begin
        hold_flag(ST_PROG_ERR);
        return SLVERR;
      end
      return SLVERR;
    endfunction

    function void add_setting(longint k, int kind, int o, int word, bit [31:0] value);
      setting_t s;
      s.k = k;
      s.kind = kind;
      s.output_index = o;
      s.word = word;
      s.value = value;
      settings.push_back(s);
    endfunction

    // ------------------------------------------------------------------------
    // Commit control
    // ------------------------------------------------------------------------
    function int commit_ctrl(longint k, bit [31:0] data);
      bit [63:0] count = 64'(4 * k);
      bit [63:0] t = {commit_hi, commit_lo};
      if (data[31]) begin
        if (pend_live && pend_time >= count + LEAD) begin
          pend_live = 1'b0;
          dropped_commits++;
          drop_apply(pend_tag);
          drop_window(pend_tag);
        end
        return OKAY;
      end
      if (pend_live && pend_time >= count + 4) begin
        hold_flag(ST_BUSY);
        busy_commits++;
        return SLVERR;
      end
      if (t < count + LEAD) begin
        hold_flag(ST_LATE);
        late_commits++;
        return SLVERR;
      end
      begin
        apply_t ap;
        longint m = longint'(t >> 2);
        ap.edge_k = m + 3;
        ap.lane = t[1:0];
        ap.mask = data[TAPS-1:0];
        for (int tap = 0; tap < TAPS; tap++) ap.fields[tap] = pack(tap);
        ap.tag = next_tag++;
        applies.push_back(ap);
        pend_live = 1'b1;
        pend_time = t;
        pend_tag = ap.tag;
        add_window(ST_COMMIT, m, m, ap.tag);
        accepted_commits++;
      end
      return OKAY;
    endfunction

    function void drop_apply(int tag);
      apply_t kept[$];
      foreach (applies[i]) if (applies[i].tag != tag) kept.push_back(applies[i]);
      applies = kept;
    endfunction

    // ------------------------------------------------------------------------
    // Read accepted at clock k
    // ------------------------------------------------------------------------
    function int read(longint k, bit [14:0] address, output bit [31:0] data,
                      output bit [31:0] mask, output int kind);
      bit [14:0] a = {address[14:2], 2'b00};
      bit [63:0] count = 64'(4 * k);
      data = '0;
      mask = '1;
      kind = READ_NOW;

      if (a >= 15'h0100 && a < 15'h0180) begin
        int o = (a - 15'h0100) / 64;
        int offset = (a - 15'h0100) % 64;
        case (offset)
          'h00: data[0] = format[o];
          'h04: data[15:0] = atten[o];
          'h08: data[19:0] = noise_level[o];
          'h0C, 'h28: ;
          'h10, 'h14, 'h18, 'h1C: data = seed[o][(offset-'h10)/4];
          'h20: kind = READ_SAT_I;
          'h24: kind = READ_SAT_Q;
          default: return SLVERR;
        endcase
        return OKAY;
      end

      case (a)
        15'h0000: data = 32'h4843_4531;
        15'h0004: data = {farrow_m, farrow_w, 8'd12, 4'd0, build};
        15'h0008: data = 41;
        15'h000C: data = 64;
        15'h0010: data = 128;
        15'h0020: status_value(data, mask);
        15'h0024: data[10:0] = irq_en;
        15'h0028: data[11:0] = clamp;
        15'h0030: begin
          data = count[31:0];
          count_shadow = count[63:32];
        end
        15'h0034: data = count_shadow;
        15'h0038, 15'h003C: begin
          bit [63:0] value = (k >= trig_k + 4) ? trig_new : trig_old;
          data = (a == 15'h0038) ? value[31:0] : value[63:32];
          if (k >= trig_k && k < trig_k + 4 && trig_old != trig_new) mask = '0;
        end
        15'h0200: data = commit_lo;
        15'h0204: data = commit_hi;
        15'h0208: ;
        15'h020C: data[0] = pend_live && pend_time >= count + 4;
        default: begin
          if (stage_address(a)) begin
            data = stage[(a-15'h1000)/64][((a-15'h1000)%64)/4];
            return OKAY;
          end
          return SLVERR;
        end
      endcase
      return OKAY;
    endfunction

  endclass

  // --------------------------------------------------------------------------
  // AXI4-Lite master
  // --------------------------------------------------------------------------
  // One transfer per call, with AW and W each delayed on their own. A reset
  // raises the epoch, which abandons every call in flight. The response
  // channels take random backpressure.
  class tb_axi_master;
    virtual tb_axi_if vif;
    int               epoch = 0;
    int               b_done = 0;
    int               r_done = 0;
    bit        [ 1:0] last_bresp;
    bit        [ 1:0] last_rresp;
    bit        [31:0] last_rdata;
    int               bready_percent = 100;
    int               rready_percent = 100;

    function new(virtual tb_axi_if vif);
      this.vif = vif;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (vif.bvalid && vif.bready) begin
          last_bresp = vif.bresp;
          b_done++;
        end
        if (vif.rvalid && vif.rready) begin
          last_rresp = vif.rresp;
          last_rdata = vif.rdata;
          r_done++;
        end
        vif.bready <= ($urandom_range(0, 99) < bready_percent);
        vif.rready <= ($urandom_range(0, 99) < rready_percent);
      end
    endtask

    function void abandon();
      epoch++;
      vif.awvalid = 1'b0;
      vif.wvalid  = 1'b0;
      vif.arvalid = 1'b0;
      b_done = 0;
      r_done = 0;
    endfunction

    task drive_aw(int my_epoch, bit [14:0] addr, int delay);
      repeat (delay) @(posedge vif.clk);
      if (my_epoch != epoch) return;
      vif.awaddr  <= addr;
      vif.awvalid <= 1'b1;
      @(posedge vif.clk);
      while (!vif.awready && my_epoch == epoch) @(posedge vif.clk);
      if (my_epoch != epoch) return;
      vif.awvalid <= 1'b0;
      vif.awaddr  <= 15'($urandom);
    endtask

    task drive_w(int my_epoch, bit [31:0] data, bit [3:0] strb, int delay);
      repeat (delay) @(posedge vif.clk);
      if (my_epoch != epoch) return;
      vif.wdata  <= data;
      vif.wstrb  <= strb;
      vif.wvalid <= 1'b1;
      @(posedge vif.clk);
      while (!vif.wready && my_epoch == epoch) @(posedge vif.clk);
      if (my_epoch != epoch) return;
      vif.wvalid <= 1'b0;
      vif.wdata  <= $urandom;
      vif.wstrb  <= 4'($urandom);
    endtask

    // Returns 0 when a reset abandoned the write
    task write(bit [14:0] addr, bit [31:0] data, bit [3:0] strb, int aw_delay, int w_delay,
               output bit done);
      int my_epoch = epoch;
      int target = b_done + 1;
      fork
        drive_aw(my_epoch, addr, aw_delay);
        drive_w(my_epoch, data, strb, w_delay);
      join
      while (b_done < target && my_epoch == epoch) @(posedge vif.clk);
      done = (my_epoch == epoch);
    endtask

    task read(bit [14:0] addr, int delay, output bit done);
      int my_epoch = epoch;
      int target = r_done + 1;
      done = 1'b0;
      repeat (delay) @(posedge vif.clk);
      if (my_epoch != epoch) return;
      vif.araddr  <= addr;
      vif.arvalid <= 1'b1;
      @(posedge vif.clk);
      while (!vif.arready && my_epoch == epoch) @(posedge vif.clk);
      if (my_epoch != epoch) return;
      vif.arvalid <= 1'b0;
      vif.araddr  <= 15'($urandom);
      while (r_done < target && my_epoch == epoch) @(posedge vif.clk);
      done = (my_epoch == epoch);
    endtask

    // Both halves of a write, presented so that they complete at the next
    // edge. Returns whether the slave was ready there.
    task write_now(bit [14:0] addr, bit [31:0] data, bit [3:0] strb, output bit ready);
      int target = b_done + 1;
      vif.awaddr  <= addr;
      vif.awvalid <= 1'b1;
      vif.wdata   <= data;
      vif.wstrb   <= strb;
      vif.wvalid  <= 1'b1;
      @(posedge vif.clk);
      ready = vif.awready && vif.wready;
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      if (!ready) return;
      while (b_done < target) @(posedge vif.clk);
    endtask

    task read_now(bit [14:0] addr, output bit ready);
      int target = r_done + 1;
      vif.araddr  <= addr;
      vif.arvalid <= 1'b1;
      @(posedge vif.clk);
      ready = vif.arready;
      vif.arvalid <= 1'b0;
      if (!ready) return;
      while (r_done < target) @(posedge vif.clk);
    endtask
  endclass

endpackage
