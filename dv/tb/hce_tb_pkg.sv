// ============================================================================
// hce_tb_pkg.sv  Testbench classes of the duplex top
// ============================================================================

`timescale 1ps/1ps

package hce_tb_pkg;

  `include "hce_params.vh"
  `include "hce_record.vh"
  `include "hce_regmap.vh"

  // ==========================================================================
  // Reference model
  // ==========================================================================
  localparam int HCE_MODEL_DUPLEX = 0;
  localparam int HCE_MODEL_ARRAY  = 1;
  localparam int HCE_RESP_OKAY    = 0;
  localparam int HCE_RESP_SLVERR  = 2;

  import "DPI-C" function void hce_model_reset(input int build);
  import "DPI-C" function void hce_model_set_playback(input int enable);
  import "DPI-C" function void hce_model_adc(input int source, input longint m,
                                             input int i0, input int i1, input int i2, input int i3,
                                             input int q0, input int q1, input int q2, input int q3);
  import "DPI-C" function int  hce_model_write(input longint k, input int addr, input int data,
                                               input int strb);
  import "DPI-C" function int  hce_model_read(input longint k, input int addr, output int data,
                                              output int mask);
  import "DPI-C" function void hce_model_trigger(input longint k);
  import "DPI-C" function int  hce_model_dac(input int port, input longint m,
                                             output int i0, output int i1, output int i2, output int i3,
                                             output int q0, output int q1, output int q2, output int q3);
  import "DPI-C" function int  hce_model_irq(input longint k);
  import "DPI-C" function int  hce_model_latency();
  import "DPI-C" function int  hce_model_write_decided();

  // Scenario RAM and playback are built. A test can still select the
  // earlier refusing model through hce_env.playback_built.
  localparam int  HCE_PLAYBACK_BUILT = 1;

  localparam int  HCE_PRINT_LIMIT  = 10;

  // BVALID of a write accepted at clock k rises at E(k + 4) at the earliest,
  // so its handshake is seen at E(k + 5) or later
  localparam int  HCE_B_LATENCY_MIN = 5;
  localparam real HCE_TOLERANCE    = 0.01;

  typedef struct {
    longint m;
    int     i[4];
    int     q[4];
  } hce_dac_word_t;

  function automatic int hce_sext12(logic [11:0] value);
    return int'($signed(value));
  endfunction

  function automatic int hce_sext16(logic [15:0] value);
    return int'($signed(value));
  endfunction

  function automatic bit [14:0] hce_stage_addr(int tap, int word);
    return 15'(HCE_REG_STAGE_BASE + 'h40 * tap + 4 * word);
  endfunction

  function automatic bit [14:0] hce_out_addr(int port, bit [5:0] offset);
    return 15'(HCE_REG_OUT_BASE + HCE_REG_OUT_STRIDE * port + offset);
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  class hce_scoreboard;
    int unsigned dac_compared[2];
    int unsigned dac_mismatches[2];
    int unsigned dac_unanswered;
    int unsigned dac_zero_words;
    int unsigned dac_zero_errors;
    int unsigned resp_compared;
    int unsigned resp_mismatches;
    int unsigned read_compared;
    int unsigned read_mismatches;
    int unsigned irq_compared;
    int unsigned irq_mismatches;
    int unsigned protocol_errors;
    int unsigned checks;
    int unsigned check_failures;
    int unsigned abandoned;
    int unsigned undecided;

    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        check_failures++;
        if (check_failures <= HCE_PRINT_LIMIT)
          $error("check failed: %s", what);
      end
    endfunction

    function void protocol(string what);
      protocol_errors++;
      if (protocol_errors <= HCE_PRINT_LIMIT)
        $error("protocol: %s", what);
    endfunction

    function int unsigned failures();
      return dac_mismatches[0] + dac_mismatches[1] + dac_zero_errors + resp_mismatches
             + read_mismatches + irq_mismatches + protocol_errors + check_failures;
    endfunction

    function void summary();
      $display("scoreboard: dac words compared %0d/%0d mismatched %0d/%0d unanswered %0d",
               dac_compared[0], dac_compared[1], dac_mismatches[0], dac_mismatches[1],
               dac_unanswered);
      $display("scoreboard: zero words %0d bad %0d, responses %0d bad %0d, reads %0d bad %0d",
               dac_zero_words, dac_zero_errors, resp_compared, resp_mismatches,
               read_compared, read_mismatches);
      $display("scoreboard: irq %0d bad %0d, checks %0d failed %0d, protocol %0d, abandoned %0d, undecided %0d",
               irq_compared, irq_mismatches, checks, check_failures, protocol_errors, abandoned,
               undecided);
    endfunction

    function void finish(string name);
      summary();
      if (dac_compared[0] == 0 || dac_compared[1] == 0)
        $fatal(1, "TEST FAILED %s: no DAC word was compared", name);
      if (resp_compared == 0 || checks == 0)
        $fatal(1, "TEST FAILED %s: no response or test check was made", name);
      if (failures() != 0)
        $fatal(1, "TEST FAILED %s: %0d failures", name, failures());
      $display("TEST PASSED %s", name);
    endfunction
  endclass

  // ==========================================================================
  // Timebase
  // ==========================================================================
  // k counts clocks from E(0). Edge 1 is the first edge that samples rst_n
  // high, so E(0) is the edge where high_edges reaches 3.
  class hce_timebase;
    int unsigned high_edges;
    longint      k;
    bit          active;
    bit          in_reset;
    int unsigned resets;
    longint      total_clocks;

    function new();
      in_reset = 1;
      k = -1000;
    endfunction

    function void update(logic rst_n_sampled);
      total_clocks++;
      if (rst_n_sampled !== 1'b1) begin
        if (!in_reset)
          resets++;
        in_reset = 1;
        active = 0;
        high_edges = 0;
        k = -1000;
      end else begin
        in_reset = 0;
        high_edges++;
        k = longint'(high_edges) - 3;
        active = (k >= 0);
      end
    endfunction
  endclass

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  typedef enum int {
    HCE_STIM_TONES,
    HCE_STIM_UNIFORM,
    HCE_STIM_FULL_SCALE,
    HCE_STIM_CONSTANT,
    HCE_STIM_ZERO,
    HCE_STIM_IMPULSE
  } hce_stim_kind_e;

  // Tone frequencies are in units of 2^-20 cycles per sample, so 314,572 is
  // 0.3 fs. The phase of each tone is kept as an exact integer.
  class hce_stimulus;
    rand hce_stim_kind_e kind;
    rand int unsigned    tones;
    rand int             tone_freq[4];
    rand int unsigned    tone_phase[4];
    rand int unsigned    tone_amplitude[4];
    rand int unsigned    pattern;
    rand int             constant_i;
    rand int             constant_q;

    longint impulse_sample;
    int     impulse_i;
    int     impulse_q;

    constraint c_kind {
      kind dist {HCE_STIM_TONES :/ 60, HCE_STIM_UNIFORM :/ 20, HCE_STIM_FULL_SCALE :/ 10,
                 HCE_STIM_CONSTANT :/ 10, HCE_STIM_ZERO :/ 0, HCE_STIM_IMPULSE :/ 0};
    }
    constraint c_tones {
      tones inside {[1:4]};
      foreach (tone_freq[t]) tone_freq[t] inside {[-314572:314572]};
      foreach (tone_phase[t]) tone_phase[t] < (1 << 20);
      foreach (tone_amplitude[t]) tone_amplitude[t] inside {[1:2047]};
    }
    constraint c_other {
      pattern < 4;
      constant_i inside {[-2048:2047]};
      constant_q inside {[-2048:2047]};
    }

    // The kind is set after the solver rather than in an inline constraint,
    // which not every simulator combines with the distribution
    function bit randomize_as(hce_stim_kind_e wanted);
      if (!randomize())
        return 0;
      kind = wanted;
      return 1;
    endfunction

    function void set_tone(int freq, int amplitude);
      kind = HCE_STIM_TONES;
      tones = 1;
      tone_freq[0] = freq;
      tone_phase[0] = 0;
      tone_amplitude[0] = amplitude;
    endfunction

    function void set_impulse(longint sample, int value_i, int value_q);
      kind = HCE_STIM_IMPULSE;
      impulse_sample = sample;
      impulse_i = value_i;
      impulse_q = value_q;
    endfunction

    function void set_constant(int value_i, int value_q);
      kind = HCE_STIM_CONSTANT;
      constant_i = value_i;
      constant_q = value_q;
    endfunction

    static function int clip12(real value);
      int result;
      result = int'(value);
      if (result > 2047)
        result = 2047;
      if (result < -2048)
        result = -2048;
      return result;
    endfunction

    // Ideal band-limited input at a real sample position, for tones only
    function void ideal(real position, output real value_i, output real value_q);
      real    total;
      real    scale;
      real    turn;
      real    angle;
      value_i = 0.0;
      value_q = 0.0;
      if (kind != HCE_STIM_TONES)
        return;
      total = 0.0;
      for (int t = 0; t < tones; t++)
        total += tone_amplitude[t];
      scale = (total > 2047.0) ? 2047.0 / total : 1.0;
      for (int t = 0; t < tones; t++) begin
        turn = (real'(tone_freq[t]) * position + real'(tone_phase[t])) / 1048576.0;
        turn = turn - $floor(turn);
        angle = 6.283185307179586 * turn;
        value_i += scale * tone_amplitude[t] * $cos(angle);
        value_q += scale * tone_amplitude[t] * $sin(angle);
      end
    endfunction

    // Tones run on the sample count from E(0) when there is one and on the
    // free-running count before it.
    function void value(longint free, longint sample, output int value_i, output int value_q);
      real    sum_i;
      real    sum_q;
      real    scale;
      real    angle;
      longint total;
      longint turn;
      int     full;
      case (kind)
        HCE_STIM_TONES: begin
          sum_i = 0.0;
          sum_q = 0.0;
          total = 0;
          for (int t = 0; t < tones; t++)
            total += tone_amplitude[t];
          scale = (total > 2047) ? 2047.0 / real'(total) : 1.0;
          for (int t = 0; t < tones; t++) begin
            turn = (longint'(tone_freq[t]) * free + tone_phase[t]) & 64'hFFFFF;
            angle = 6.283185307179586 * real'(turn) / 1048576.0;
            sum_i += scale * tone_amplitude[t] * $cos(angle);
            sum_q += scale * tone_amplitude[t] * $sin(angle);
          end
          value_i = clip12(sum_i);
          value_q = clip12(sum_q);
        end
        HCE_STIM_UNIFORM: begin
          value_i = int'($urandom_range(4095)) - 2048;
          value_q = int'($urandom_range(4095)) - 2048;
        end
        HCE_STIM_FULL_SCALE: begin
          case (pattern)
            0: full = 1;
            1: full = 0;
            2: full = free[0];
            default: full = $urandom_range(1);
          endcase
          value_i = full ? 2047 : -2048;
          value_q = (pattern == 3) ? (($urandom_range(1) == 1) ? 2047 : -2048) : value_i;
        end
        HCE_STIM_CONSTANT: begin
          value_i = constant_i;
          value_q = constant_q;
        end
        HCE_STIM_IMPULSE: begin
          value_i = (sample == impulse_sample) ? impulse_i : 0;
          value_q = (sample == impulse_sample) ? impulse_q : 0;
        end
        default: begin
          value_i = 0;
          value_q = 0;
        end
      endcase
    endfunction
  endclass

  // ==========================================================================
  // ADC driver
  // ==========================================================================
  class hce_adc_driver;
    virtual hce_duplex_if vif;
    int                   source;
    hce_stimulus          stimulus;
    longint               free;
    longint unsigned      words;
    int                   history_i[$];
    int                   history_q[$];
    longint               since;

    function new(virtual hce_duplex_if vif, int source);
      this.vif = vif;
      this.source = source;
      stimulus = new();
      stimulus.kind = HCE_STIM_ZERO;
    endfunction

    // Word k as the block took it at E(k)
    function void to_model(longint k);
      logic [47:0] bus_i;
      logic [47:0] bus_q;
      if (source == 0) begin
        bus_i = vif.cb.adc_a_i;
        bus_q = vif.cb.adc_a_q;
      end else begin
        bus_i = vif.cb.adc_b_i;
        bus_q = vif.cb.adc_b_q;
      end
      if (k == 0) begin
        history_i.delete();
        history_q.delete();
      end
      for (int lane = 0; lane < 4; lane++) begin
        history_i.push_back(hce_sext12(bus_i[12 * lane +: 12]));
        history_q.push_back(hce_sext12(bus_q[12 * lane +: 12]));
      end
      hce_model_adc(source, k,
                    hce_sext12(bus_i[11:0]), hce_sext12(bus_i[23:12]),
                    hce_sext12(bus_i[35:24]), hce_sext12(bus_i[47:36]),
                    hce_sext12(bus_q[11:0]), hce_sext12(bus_q[23:12]),
                    hce_sext12(bus_q[35:24]), hce_sext12(bus_q[47:36]));
      words++;
    endfunction

    // Word for the next edge, k + 1
    function void drive(longint k, bit timed);
      logic [47:0] bus_i;
      logic [47:0] bus_q;
      int          value_i;
      int          value_q;
      longint      sample;
      for (int lane = 0; lane < 4; lane++) begin
        sample = timed ? 4 * (k + 1) + lane : -1;
        stimulus.value(timed ? sample : 4 * free + lane, sample, value_i, value_q);
        bus_i[12 * lane +: 12] = value_i[11:0];
        bus_q[12 * lane +: 12] = value_q[11:0];
      end
      free++;
      if (source == 0) begin
        vif.adc_a_i <= bus_i;
        vif.adc_a_q <= bus_q;
      end else begin
        vif.adc_b_i <= bus_i;
        vif.adc_b_q <= bus_q;
      end
    endfunction
  endclass

  // ==========================================================================
  // AXI4-Lite master
  // ==========================================================================
  class hce_axi_item;
    bit        write;
    bit [14:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    bit        immediate;

    int        address_wait;
    int        data_wait;
    int        ready_percent;
    int        response_waits;

    bit        opened;
    bit        address_done;
    bit        data_done;
    bit        accepted;
    longint    address_k;
    longint    data_k;
    longint    accept_k;
    int        expected_resp;
    int        expected_data;
    int        expected_mask;

    bit        decided;
    bit        done;
    bit        abandoned;
    bit [1:0]  resp;
    bit [31:0] rdata;
    longint    response_k;
    bit        match;

    function new(bit write, bit [14:0] addr, bit [31:0] data, bit [3:0] strb, bit immediate);
      this.write = write;
      this.addr = addr;
      this.data = data;
      this.strb = strb;
      this.immediate = immediate;
    endfunction
  endclass

  // Ready pattern of one response channel. Outside stress mode every
  // response gets its own ready percentage and is taken after four waiting
  // clocks. In stress mode the channel is held low for up to hold_max
  // clocks at random, and is otherwise ready at ready_percent. A test can
  // hold the line low with held.
  class hce_ready_pattern;
    bit held;
    bit stress;
    int ready_percent;
    int hold_percent;
    int hold_max;
    int hold_left;

    function new();
      ready_percent = 70;
      hold_percent = 2;
      hold_max = 40;
    endfunction

    function void reset();
      hold_left = 0;
    endfunction

    function bit next(hce_axi_item item, logic valid, bit ready);
      if (!stress) begin
        if (item == null)
          return ready && ($urandom_range(1) == 1);
        if (valid === 1'b1)
          item.response_waits++;
        if (item.response_waits >= 4)
          return 1'b1;
        return $urandom_range(99) < item.ready_percent;
      end
      if (hold_left > 0) begin
        hold_left--;
        return 1'b0;
      end
      if ($urandom_range(99) < hold_percent) begin
        hold_left = $urandom_range(hold_max, 2) - 1;
        return 1'b0;
      end
      return $urandom_range(99) < ready_percent;
    endfunction
  endclass

  // Writes and reads are pipelined. AW and W of the writes run in order on
  // their own channels, each with its own valid delay, so the address of a
  // write may lead its data, follow it or come in the same clock. A write
  // is accepted at the edge of its later handshake. B and R responses are
  // matched in order. With burst set every delay is zero and both ready
  // lines stay high, so a write and a read can be accepted on every clock.
  class hce_axi_master;
    virtual hce_duplex_if vif;
    hce_scoreboard        scoreboard;
    hce_axi_item          write_queue[$];
    hce_axi_item          read_queue[$];
    hce_axi_item          writes_open[$];
    hce_axi_item          writes_accepted[$];
    hce_axi_item          reads_open[$];
    hce_axi_item          reads_accepted[$];
    hce_ready_pattern     b_pattern;
    hce_ready_pattern     r_pattern;
    int                   wait_max;
    int                   open_max;
    bit                   burst;
    bit                   accepting;
    int                   idle_clocks;
    int unsigned          writes_done;
    int unsigned          reads_done;
    int unsigned          writes_accepted_count;
    int unsigned          reads_accepted_count;
    int unsigned          address_first;
    int unsigned          data_first;
    int unsigned          together;
    longint               last_write_k;
    longint               last_read_k;
    bit                   trace;

    function new(virtual hce_duplex_if vif, hce_scoreboard scoreboard);
      this.vif = vif;
      this.scoreboard = scoreboard;
      wait_max = 3;
      open_max = 1;
      b_pattern = new();
      r_pattern = new();
      last_write_k = -(64'd1 << 40);
      last_read_k = -(64'd1 << 40);
      trace = $test$plusargs("AXI_TRACE");
    endfunction

    // Stress mode: random valid delays up to wait_max on AW, W and AR,
    // many writes and reads in flight, and long BREADY and RREADY holds
    function void set_stress(bit on, int delay_max = 3, int in_flight = 16);
      b_pattern.stress = on;
      r_pattern.stress = on;
      wait_max = delay_max;
      open_max = on ? in_flight : 1;
    endfunction

    function void plan(hce_axi_item item);
      int choice;
      if (item.immediate || burst) begin
        item.address_wait = 0;
        item.data_wait = 0;
        item.ready_percent = 100;
        return;
      end
      item.address_wait = (wait_max > 0) ? $urandom_range(wait_max) : 0;
      item.data_wait = (wait_max > 0) ? $urandom_range(wait_max) : 0;
      if (b_pattern.stress && $urandom_range(3) == 0) begin
        item.address_wait = 0;
        item.data_wait = 0;
      end
      choice = $urandom_range(3);
      item.ready_percent = (choice == 0) ? 30 : (choice == 1) ? 70 : 100;
    endfunction

    function void abandon(hce_axi_item item);
      if (item == null || item.done)
        return;
      item.abandoned = 1;
      item.done = 1;
      scoreboard.abandoned++;
    endfunction

    function void abandon_all(ref hce_axi_item items[$]);
      foreach (items[index])
        abandon(items[index]);
      items.delete();
    endfunction

    virtual function void reset();
      abandon_all(writes_open);
      abandon_all(writes_accepted);
      abandon_all(reads_open);
      abandon_all(reads_accepted);
      abandon_all(write_queue);
      abandon_all(read_queue);
      b_pattern.reset();
      r_pattern.reset();
      last_write_k = -(64'd1 << 40);
      last_read_k = -(64'd1 << 40);
      idle();
    endfunction

    function void idle();
      vif.s_axi_awvalid <= 1'b0;
      vif.s_axi_wvalid <= 1'b0;
      vif.s_axi_arvalid <= 1'b0;
      vif.s_axi_bready <= 1'b0;
      vif.s_axi_rready <= 1'b0;
    endfunction

    // Drop the request valids with rst_n, as a master in the same reset
    // domain would.
    task watch_reset();
      forever begin
        @(negedge vif.rst_n);
        vif.s_axi_awvalid <= 1'b0;
        vif.s_axi_wvalid <= 1'b0;
        vif.s_axi_arvalid <= 1'b0;
      end
    endtask

    // ------------------------------------------------------------------------
    // Handshakes seen at edge k, writes before reads
    // ------------------------------------------------------------------------
    function hce_axi_item first_without_address();
      foreach (writes_open[index])
        if (!writes_open[index].address_done)
          return writes_open[index];
      return null;
    endfunction

    function hce_axi_item first_without_data();
      foreach (writes_open[index])
        if (!writes_open[index].data_done)
          return writes_open[index];
      return null;
    endfunction

    function void accept_write(hce_axi_item item, longint k, bit active);
      item.accepted = 1;
      item.accept_k = k;
      writes_accepted_count++;
      if (item.address_k < item.data_k)
        address_first++;
      else if (item.data_k < item.address_k)
        data_first++;
      else
        together++;
      if (last_write_k == k)
        scoreboard.protocol($sformatf("two writes accepted at clock %0d", k));
      last_write_k = k;
      if (trace)
        $display("axi: write 0x%04h 0x%08h strb %b accepted at clock %0d", item.addr, item.data,
                 item.strb, k);
      if (active) begin
        item.expected_resp = hce_model_write(k, int'(item.addr), int'(item.data),
                                             int'(item.strb));
        item.decided = hce_model_write_decided() != 0;
        if (!item.decided) begin
          scoreboard.undecided++;
          $display("note: write 0x%08h to 0x%04h at clock %0d met a state change in its window, BRESP not compared",
                   item.data, item.addr, k);
        end
      end else begin
        scoreboard.protocol($sformatf("write to 0x%04h accepted at clock %0d before E(0)",
                                      item.addr, k));
      end
    endfunction

    function void write_response(hce_axi_item item, longint k);
      item.resp = vif.cb.s_axi_bresp;
      item.response_k = k;
      if (k - item.accept_k < HCE_B_LATENCY_MIN)
        scoreboard.protocol($sformatf("B response at clock %0d for the write accepted at %0d",
                                      k, item.accept_k));
      item.match = (int'(item.resp) == item.expected_resp) || !item.decided;
      if (item.decided)
        scoreboard.resp_compared++;
      if (!item.match) begin
        scoreboard.resp_mismatches++;
        if (scoreboard.resp_mismatches <= HCE_PRINT_LIMIT)
          $error("BRESP mismatch: write 0x%04h data 0x%08h strb %b accepted at clock %0d, expected %0d, seen %0d",
                 item.addr, item.data, item.strb, item.accept_k, item.expected_resp, item.resp);
      end
      item.done = 1;
      writes_done++;
    endfunction

    function void accept_read(hce_axi_item item, longint k, bit active);
      int data;
      int mask;
      item.accepted = 1;
      item.address_done = 1;
      item.accept_k = k;
      reads_accepted_count++;
      if (trace)
        $display("axi: read 0x%04h accepted at clock %0d", item.addr, k);
      if (active) begin
        item.expected_resp = hce_model_read(k, int'(item.addr), data, mask);
        item.expected_data = data;
        item.expected_mask = mask;
      end else begin
        scoreboard.protocol($sformatf("read of 0x%04h accepted at clock %0d before E(0)",
                                      item.addr, k));
      end
    endfunction

    function void read_response(hce_axi_item item, longint k);
      item.resp = vif.cb.s_axi_rresp;
      item.rdata = vif.cb.s_axi_rdata;
      item.response_k = k;
      scoreboard.resp_compared++;
      scoreboard.read_compared++;
      item.match = 1;
      if (int'(item.resp) != item.expected_resp) begin
        item.match = 0;
        scoreboard.resp_mismatches++;
        if (scoreboard.resp_mismatches <= HCE_PRINT_LIMIT)
          $error("RRESP mismatch: read 0x%04h accepted at clock %0d, expected %0d, seen %0d",
                 item.addr, item.accept_k, item.expected_resp, item.resp);
      end
      if (((item.rdata ^ item.expected_data) & item.expected_mask) != 0) begin
        item.match = 0;
        scoreboard.read_mismatches++;
        if (scoreboard.read_mismatches <= HCE_PRINT_LIMIT)
          $error("read data mismatch: 0x%04h accepted at clock %0d, expected 0x%08h mask 0x%08h, seen 0x%08h",
                 item.addr, item.accept_k, item.expected_data, item.expected_mask, item.rdata);
      end
      item.done = 1;
      reads_done++;
    endfunction

    virtual function void sample(longint k, bit active);
      hce_axi_item item;

      // Write address and data
      if (vif.cb.s_axi_awvalid && vif.cb.s_axi_awready) begin
        item = first_without_address();
        if (item == null) begin
          scoreboard.protocol($sformatf("AW handshake at clock %0d without a write", k));
        end else begin
          item.address_done = 1;
          item.address_k = k;
        end
      end
      if (vif.cb.s_axi_wvalid && vif.cb.s_axi_wready) begin
        item = first_without_data();
        if (item == null) begin
          scoreboard.protocol($sformatf("W handshake at clock %0d without a write", k));
        end else begin
          item.data_done = 1;
          item.data_k = k;
        end
      end
      while (writes_open.size() > 0 && writes_open[0].address_done && writes_open[0].data_done) begin
        item = writes_open.pop_front();
        accept_write(item, k, active);
        writes_accepted.push_back(item);
      end

      // Write response
      if (vif.cb.s_axi_bvalid && vif.cb.s_axi_bready) begin
        if (writes_accepted.size() == 0 || writes_accepted[0].accept_k >= k)
          scoreboard.protocol($sformatf("write response at clock %0d without an accepted write", k));
        else
          write_response(writes_accepted.pop_front(), k);
      end

      // Read address
      if (vif.cb.s_axi_arvalid && vif.cb.s_axi_arready) begin
        if (reads_open.size() == 0) begin
          scoreboard.protocol($sformatf("AR handshake at clock %0d without a read", k));
        end else begin
          item = reads_open.pop_front();
          if (last_read_k == k)
            scoreboard.protocol($sformatf("two reads accepted at clock %0d", k));
          last_read_k = k;
          accept_read(item, k, active);
          reads_accepted.push_back(item);
        end
      end

      // Read data
      if (vif.cb.s_axi_rvalid && vif.cb.s_axi_rready) begin
        if (reads_accepted.size() == 0 || reads_accepted[0].accept_k >= k)
          scoreboard.protocol($sformatf("read data at clock %0d without an accepted read", k));
        else
          read_response(reads_accepted.pop_front(), k);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Values for the next edge
    // ------------------------------------------------------------------------
    // A new write is opened only when the AW or the W channel has nothing
    // left to send, so that a request pushed to the front of the queue
    // overtakes the queued ones. Outside stress mode one write and one read
    // are open at a time. AXI valids start at k = -1 at the
    // earliest, so that the first handshake can complete at E(0).
    function void open_writes(bit ready);
      while (ready && write_queue.size() > 0 && writes_open.size() < open_max
             && (first_without_address() == null || first_without_data() == null)) begin
        writes_open.push_back(write_queue.pop_front());
        writes_open[$].opened = 1;
        plan(writes_open[$]);
      end
    endfunction

    function bit count_down(ref int delay);
      if (delay > 0) begin
        delay--;
        return 0;
      end
      return 1;
    endfunction

    virtual function void drive(longint k, bit ready);
      hce_axi_item item;
      bit          valid;

      open_writes(ready);

      item = first_without_address();
      valid = (item != null) ? count_down(item.address_wait) : 0;
      vif.s_axi_awvalid <= valid;
      vif.s_axi_awaddr <= valid ? item.addr : 15'($urandom);
      vif.s_axi_awprot <= 3'($urandom);

      item = first_without_data();
      valid = (item != null) ? count_down(item.data_wait) : 0;
      vif.s_axi_wvalid <= valid;
      if (valid) begin
        vif.s_axi_wdata <= item.data;
        vif.s_axi_wstrb <= item.strb;
      end else begin
        vif.s_axi_wdata <= $urandom;
        vif.s_axi_wstrb <= 4'($urandom);
      end

      if (b_pattern.held)
        vif.s_axi_bready <= 1'b0;
      else if (burst)
        vif.s_axi_bready <= 1'b1;
      else
        vif.s_axi_bready <= b_pattern.next((writes_accepted.size() > 0) ? writes_accepted[0] : null,
                                           vif.cb.s_axi_bvalid, ready);

      while (ready && read_queue.size() > 0 && reads_open.size() < open_max) begin
        reads_open.push_back(read_queue.pop_front());
        reads_open[$].opened = 1;
        plan(reads_open[$]);
      end
      item = (reads_open.size() > 0) ? reads_open[0] : null;
      valid = (item != null) ? count_down(item.address_wait) : 0;
      vif.s_axi_arvalid <= valid;
      vif.s_axi_araddr <= valid ? item.addr : 15'($urandom);
      vif.s_axi_arprot <= 3'($urandom);

      if (r_pattern.held)
        vif.s_axi_rready <= 1'b0;
      else if (burst)
        vif.s_axi_rready <= 1'b1;
      else
        vif.s_axi_rready <= r_pattern.next((reads_accepted.size() > 0) ? reads_accepted[0] : null,
                                           vif.cb.s_axi_rvalid, ready);

      if (busy())
        idle_clocks = 0;
      else
        idle_clocks++;
    endfunction

    // ------------------------------------------------------------------------
    // Requests
    // ------------------------------------------------------------------------
    // Requests made while the block is in reset are abandoned at once, so
    // that the first-clock transfers lead the queues after every reset.
    function hce_axi_item push_write(bit [14:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                                     bit immediate = 0);
      hce_axi_item item;
      item = new(1, addr, data, strb, immediate);
      if (accepting)
        write_queue.push_back(item);
      else
        abandon(item);
      return item;
    endfunction

    function hce_axi_item push_read(bit [14:0] addr, bit immediate = 0);
      hce_axi_item item;
      item = new(0, addr, 0, 4'hF, immediate);
      if (accepting)
        read_queue.push_back(item);
      else
        abandon(item);
      return item;
    endfunction

    // Served ahead of every queued request that is not yet on the bus
    function hce_axi_item push_urgent(bit [14:0] addr, bit [31:0] data);
      hce_axi_item item;
      item = new(1, addr, data, 4'hF, 1);
      if (accepting)
        write_queue.push_front(item);
      else
        abandon(item);
      return item;
    endfunction

    function hce_axi_item read_urgent(bit [14:0] addr);
      hce_axi_item item;
      item = new(0, addr, 0, 4'hF, 1);
      if (accepting)
        read_queue.push_front(item);
      else
        abandon(item);
      return item;
    endfunction

    // Writes not yet on the bus are dropped
    function void drop_queued();
      abandon_all(write_queue);
    endfunction

    virtual function bit busy();
      return write_queue.size() != 0 || read_queue.size() != 0 || writes_open.size() != 0
             || writes_accepted.size() != 0 || reads_open.size() != 0
             || reads_accepted.size() != 0;
    endfunction
  endclass

  // ==========================================================================
  // Trigger driver
  // ==========================================================================
  class hce_trigger_driver;
    virtual hce_duplex_if vif;
    logic                 previous;
    longint               seen[$];

    function new(virtual hce_duplex_if vif);
      this.vif = vif;
    endfunction

    function void reset();
      previous = 1'bx;
    endfunction

    // A rising edge seen by the first synchronizer flop at E(k)
    function void sample(longint k, bit active);
      logic current;
      current = vif.cb.trigger;
      if (active && k > 0 && previous === 1'b0 && current === 1'b1) begin
        hce_model_trigger(k);
        seen.push_back(k);
      end
      previous = active ? current : 1'bx;
    endfunction

    // Levels change away from the edges, at a random point of the clock
    task pulse(int high_clocks, int low_clocks);
      @(posedge vif.clk);
      #($urandom_range(2000, 200) * 1ps);
      vif.trigger = 1'b1;
      repeat (high_clocks)
        @(posedge vif.clk);
      #($urandom_range(2000, 200) * 1ps);
      vif.trigger = 1'b0;
      repeat (low_clocks)
        @(posedge vif.clk);
    endtask
  endclass

  // ==========================================================================
  // DAC monitor
  // ==========================================================================
  // The word seen at E(k) was launched at E(k - 1). Words launched before
  // E(L) must be zero, and word m launched at E(m + L) is compared with the
  // model answer taken at clock m + L.
  class hce_dac_monitor;
    virtual hce_duplex_if vif;
    hce_scoreboard        scoreboard;
    int                   latency;
    bit                   expected_valid[2];
    hce_dac_word_t        expected[2];
    bit                   capture;
    hce_dac_word_t        captured[2][$];
    int unsigned          printed;
    string                port_name[2];

    function new(virtual hce_duplex_if vif, hce_scoreboard scoreboard, int latency);
      this.vif = vif;
      this.scoreboard = scoreboard;
      this.latency = latency;
      port_name = '{"dac_b", "dac_a"};
    endfunction

    function void reset();
      expected_valid[0] = 0;
      expected_valid[1] = 0;
    endfunction

    function void seen_word(int port, longint m, output hce_dac_word_t word);
      logic [63:0] bus_i;
      logic [63:0] bus_q;
      bus_i = (port == 0) ? vif.cb.dac_b_i : vif.cb.dac_a_i;
      bus_q = (port == 0) ? vif.cb.dac_b_q : vif.cb.dac_a_q;
      word.m = m;
      for (int lane = 0; lane < 4; lane++) begin
        word.i[lane] = $isunknown(bus_i[16 * lane +: 16]) ? 32'h7FFF_FFFF
                                                            : hce_sext16(bus_i[16 * lane +: 16]);
        word.q[lane] = $isunknown(bus_q[16 * lane +: 16]) ? 32'h7FFF_FFFF
                                                            : hce_sext16(bus_q[16 * lane +: 16]);
      end
    endfunction

    function void report(int port, longint k, int lane, string part, int expected_code,
                         int seen_code);
      printed++;
      if (printed <= HCE_PRINT_LIMIT)
        $error("DAC mismatch: output %0d (%s) clock %0d word %0d lane %0d %s expected 0x%04h seen %s",
               port, port_name[port], k, k - 1 - latency, lane, part,
               expected_code & 'hFFFF,
               (seen_code == 32'h7FFF_FFFF) ? "x" : $sformatf("0x%04h", seen_code & 'hFFFF));
    endfunction

    // The first edge after time zero shows the start state, see the top
    // checker
    function void sample(longint k, bit active, bit first_edge);
      hce_dac_word_t word;
      bit            bad;
      int            answer;
      for (int port = 0; port < 2; port++) begin
        if (first_edge)
          continue;
        seen_word(port, k - 1 - latency, word);
        bad = 0;
        if (!active || k <= latency) begin
          scoreboard.dac_zero_words++;
          for (int lane = 0; lane < 4; lane++) begin
            if (word.i[lane] != 0 || word.q[lane] != 0) begin
              bad = 1;
              report(port, k, lane, "zero", 0, (word.i[lane] != 0) ? word.i[lane] : word.q[lane]);
            end
          end
          if (bad)
            scoreboard.dac_zero_errors++;
        end else if (expected_valid[port]) begin
          scoreboard.dac_compared[port]++;
          for (int lane = 0; lane < 4; lane++) begin
            if (word.i[lane][15:0] !== expected[port].i[lane][15:0] || word.i[lane] == 32'h7FFF_FFFF) begin
              bad = 1;
              report(port, k, lane, "I", expected[port].i[lane], word.i[lane]);
            end
            if (word.q[lane][15:0] !== expected[port].q[lane][15:0] || word.q[lane] == 32'h7FFF_FFFF) begin
              bad = 1;
              report(port, k, lane, "Q", expected[port].q[lane], word.q[lane]);
            end
          end
          if (bad)
            scoreboard.dac_mismatches[port]++;
        end else begin
          scoreboard.dac_unanswered++;
        end
        if (capture && active && k > latency)
          captured[port].push_back(word);
      end

      for (int port = 0; port < 2; port++) begin
        expected_valid[port] = 0;
        if (active && k >= latency) begin
          answer = hce_model_dac(port, k - latency,
                                 expected[port].i[0], expected[port].i[1],
                                 expected[port].i[2], expected[port].i[3],
                                 expected[port].q[0], expected[port].q[1],
                                 expected[port].q[2], expected[port].q[3]);
          expected[port].m = k - latency;
          expected_valid[port] = (answer == 0);
        end
      end
    endfunction

    function void clear_capture();
      captured[0].delete();
      captured[1].delete();
    endfunction
  endclass

  // ==========================================================================
  // Interrupt checker
  // ==========================================================================
  // The model answer for clock k is compared with the level seen at E(k + 1),
  // the value the block drives during clock k.
  class hce_irq_checker;
    virtual hce_duplex_if vif;
    hce_scoreboard        scoreboard;
    int                   expected;
    int unsigned          high_clocks;

    // Model answer and level of each clock of a watched window
    longint               watch_first;
    longint               watch_last;
    int                   watch_answer[longint];
    logic                 watch_level[longint];

    function new(virtual hce_duplex_if vif, hce_scoreboard scoreboard);
      this.vif = vif;
      this.scoreboard = scoreboard;
      expected = -1;
      watch(1, 0);
    endfunction

    function void reset();
      expected = -1;
    endfunction

    function void watch(longint first, longint last);
      watch_first = first;
      watch_last = last;
      watch_answer.delete();
      watch_level.delete();
    endfunction

    function void sample(longint k, bit active, bit first_edge);
      logic seen;
      seen = vif.cb.irq;
      if (seen === 1'b1)
        high_clocks++;
      if (first_edge) begin
        expected = -1;
      end else if (!active || k == 0) begin
        if (seen !== 1'b0) begin
          scoreboard.irq_mismatches++;
          if (scoreboard.irq_mismatches <= HCE_PRINT_LIMIT)
            $error("irq %b before E(1) at clock %0d", seen, k);
        end
      end else if (expected >= 0) begin
        scoreboard.irq_compared++;
        if (seen !== expected[0]) begin
          scoreboard.irq_mismatches++;
          if (scoreboard.irq_mismatches <= HCE_PRINT_LIMIT)
            $error("irq mismatch at clock %0d: expected %0d, seen %b", k - 1, expected, seen);
        end
      end
      if (!first_edge && active && k > 0 && k - 1 >= watch_first && k - 1 <= watch_last) begin
        watch_answer[k - 1] = expected;
        watch_level[k - 1] = seen;
      end
      expected = active ? hce_model_irq(k) : -1;
    endfunction
  endclass

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  class hce_watchdog;
    longint limit;
    longint clocks;

    function new(longint limit);
      this.limit = limit;
    endfunction

    function void sample();
      clocks++;
      if (clocks > limit)
        $fatal(1, "watchdog: no end after %0d clocks", limit);
    endfunction
  endclass

  // ==========================================================================
  // Environment
  // ==========================================================================
  class hce_env;
    virtual hce_duplex_if vif;
    hce_scoreboard        scoreboard;
    hce_timebase          timebase;
    hce_adc_driver        adc[2];
    hce_axi_master        axi;
    hce_trigger_driver    trigger;
    hce_dac_monitor       dac;
    hce_irq_checker       irq;
    hce_watchdog          watchdog;
    int                   latency;
    int                   playback_built;
    event                 stepped;
    hce_axi_item          first_write[$];
    hce_axi_item          first_read[$];
    int                   build;

    // The Array build carries adc on adc_a, dac_0 on dac_b and dac_1 on
    // dac_a. Its one input serves both outputs, so adc[1] is adc[0].
    function new(virtual hce_duplex_if vif, int build = HCE_MODEL_DUPLEX);
      this.vif = vif;
      this.build = build;
      latency = hce_model_latency();
      scoreboard = new();
      timebase = new();
      adc[0] = new(vif, 0);
      if (build == HCE_MODEL_ARRAY)
        adc[1] = adc[0];
      else
        adc[1] = new(vif, 1);
      axi = new(vif, scoreboard);
      trigger = new(vif);
      dac = new(vif, scoreboard, latency);
      if (build == HCE_MODEL_ARRAY)
        dac.port_name = '{"dac_0", "dac_1"};
      irq = new(vif, scoreboard);
      watchdog = new(400000);
      playback_built = HCE_PLAYBACK_BUILT;
    endfunction

    function longint k();
      return timebase.k;
    endfunction

    // rst_n falls before the first edge rather than starting low, so the
    // asynchronous reset acts on any random start state.
    task run();
      vif.trigger = 1'b0;
      axi.idle();
      fork
        axi.watch_reset();
      join_none
      #($urandom_range(900, 100) * 1ps);
      vif.rst_n = 1'b0;
      forever begin
        @(vif.cb);
        step();
      end
    endtask

    // Model calls within one clock: ADC words, writes, reads, trigger, DAC, irq
    function void step();
      bit was_reset;
      was_reset = timebase.in_reset;
      timebase.update(vif.cb.rst_n);
      if (timebase.in_reset && !was_reset) begin
        axi.accepting = 0;
        axi.reset();
        dac.reset();
        irq.reset();
        trigger.reset();
      end
      if (timebase.k == 0) begin
        hce_model_set_playback(playback_built);
        hce_model_reset(build);
      end
      if (timebase.active) begin
        adc[0].to_model(timebase.k);
        if (build != HCE_MODEL_ARRAY)
          adc[1].to_model(timebase.k);
      end
      axi.sample(timebase.k, timebase.active);
      trigger.sample(timebase.k, timebase.active);
      dac.sample(timebase.k, timebase.active, timebase.total_clocks == 1);
      irq.sample(timebase.k, timebase.active, timebase.total_clocks == 1);
      adc[0].drive(timebase.k, timebase.k >= -1);
      if (build != HCE_MODEL_ARRAY)
        adc[1].drive(timebase.k, timebase.k >= -1);
      if (timebase.in_reset)
        axi.idle();
      else
        axi.drive(timebase.k, timebase.k >= -1);
      watchdog.sample();
      -> stepped;
    endfunction

    task clocks(int count);
      repeat (count)
        @(stepped);
    endtask

    // Asserts rst_n away from the edges, holds it and releases it the same
    // way. A write and a read are queued for the first clock, E(0).
    task reset_dut(int hold_clocks);
      hce_axi_item write_item;
      hce_axi_item read_item;
      int          count;
      @(posedge vif.clk);
      #($urandom_range(2000, 200) * 1ps);
      vif.rst_n = 1'b0;
      axi.accepting = 0;
      axi.reset();
      repeat (hold_clocks)
        @(posedge vif.clk);
      #($urandom_range(2000, 200) * 1ps);
      vif.rst_n = 1'b1;
      axi.reset();
      axi.accepting = 1;
      first_clock_access(write_item, read_item);
      while (timebase.k < 0 || timebase.in_reset)
        @(stepped);
      while ((!write_item.done || !read_item.done) && count < 1000) begin
        @(stepped);
        count++;
      end
      first_write.push_back(write_item);
      first_read.push_back(read_item);
      check_first_clock(write_item, read_item);
    endtask

    function void first_clock_access(output hce_axi_item write_item, output hce_axi_item read_item);
      bit [14:0] address;
      bit [31:0] data;
      int        choice;
      choice = $urandom_range(3);
      data = $urandom;
      case (choice)
        0: address = HCE_REG_IRQ_EN;
        1: address = hce_stage_addr($urandom_range(11), HCE_W_RESERVED);
        2: address = HCE_REG_COMMIT_HI;
        default: address = HCE_REG_COMMIT_LO;
      endcase
      write_item = axi.push_write(address, data, 4'hF, 1);
      choice = $urandom_range(2);
      read_item = axi.push_read((choice == 0) ? address : (choice == 1) ? HCE_REG_COUNT_LO
                                                                        : HCE_REG_ID, 1);
    endfunction

    function void check_first_clock(hce_axi_item write_item, hce_axi_item read_item);
      scoreboard.check(!write_item.abandoned && !read_item.abandoned,
                       "first-clock write and read completed");
      scoreboard.check(write_item.resp == 2'(HCE_RESP_OKAY),
                       $sformatf("first-clock write to 0x%04h gives OKAY", write_item.addr));
      scoreboard.check(read_item.resp == 2'(HCE_RESP_OKAY),
                       $sformatf("first-clock read of 0x%04h gives OKAY", read_item.addr));
      if (read_item.addr == HCE_REG_COUNT_LO)
        scoreboard.check(read_item.rdata == 32'(4 * read_item.accept_k),
                         $sformatf("COUNT_LO 0x%08h read at clock %0d", read_item.rdata,
                                   read_item.accept_k));
      if (read_item.addr == HCE_REG_ID)
        scoreboard.check(read_item.rdata == HCE_ID_VALUE, "ID read in the first clock");
      $display("first clock after reset %0d: write 0x%04h accepted at %0d, read 0x%04h at %0d",
               timebase.resets, write_item.addr, write_item.accept_k, read_item.addr,
               read_item.accept_k);
    endfunction
  endclass

  // ==========================================================================
  // Tap record
  // ==========================================================================
  class hce_tap_record;
    rand bit          load_delay;
    rand bit          load_rate;
    rand bit          load_phase;
    rand bit          load_freq;
    rand bit          load_gain;
    rand bit          load_enable;
    rand bit          load_offset;
    rand bit          enable;
    rand bit [12:0]   delay_int;
    rand bit [39:0]   delay_frac;
    rand int          rate;
    rand bit [31:0]   phase;
    rand int          freq;
    rand shortint     gain_i;
    rand shortint     gain_q;
    rand int          step_i;
    rand int          step_q;
    rand bit [15:0]   ramp;
    rand bit [19:0]   offset0;
    rand bit [19:0]   offset1;
    rand bit [15:0]   poffset0;
    rand bit [15:0]   poffset1;
    rand bit [31:0]   reserved;
    rand bit [31:0]   time_lo;
    rand bit [31:0]   time_hi;
    rand bit [3:0]    control_tap;
    rand bit [1:0]    control_flags;
    rand bit [1:0]    rate_kind;
    rand bit [1:0]    freq_kind;
    int               gain_limit;

    // Signed ranges are applied after the solver, which keeps the
    // constraints plain for every simulator
    constraint c_delay {
      delay_int dist {[0:15] :/ 20, [16:1023] :/ 40, [1024:8191] :/ 40};
    }
    constraint c_kinds {
      rate_kind dist {0 :/ 40, 1 :/ 40, 2 :/ 20};
      freq_kind dist {0 :/ 40, 1 :/ 40, 2 :/ 20};
    }
    constraint c_ramp {
      ramp dist {0 :/ 40, 1 :/ 10, [2:4095] :/ 50};
    }

    function void post_randomize();
      case (rate_kind)
        0: rate = 0;
        1: rate = rate % 32'sd16777217;
        default: ;
      endcase
      case (freq_kind)
        0: freq = 0;
        1: freq = freq % 32'sd67108865;
        default: ;
      endcase
      gain_i = 16'(int'(gain_i) % (gain_limit + 1));
      gain_q = 16'(int'(gain_q) % (gain_limit + 1));
    endfunction

    function new();
      gain_limit = 4096;
    endfunction

    function void clear();
      {load_delay, load_rate, load_phase, load_freq, load_gain, load_enable, load_offset} = '0;
      enable = 0;
      delay_int = 0;
      delay_frac = 0;
      rate = 0;
      phase = 0;
      freq = 0;
      gain_i = 0;
      gain_q = 0;
      step_i = 0;
      step_q = 0;
      ramp = 0;
      offset0 = 0;
      offset1 = 0;
      poffset0 = 0;
      poffset1 = 0;
      reserved = 0;
      time_lo = 0;
      time_hi = 0;
      control_tap = 0;
      control_flags = 0;
    endfunction

    function void load_all();
      {load_delay, load_rate, load_phase, load_freq, load_gain, load_enable} = '1;
    endfunction

    function longint delay();
      return longint'({delay_int, delay_frac});
    endfunction

    function void set_delay(longint value);
      {delay_int, delay_frac} = value[52:0];
    endfunction

    function hce_tap_record copy();
      hce_tap_record result;
      result = new();
      result.load_delay = load_delay;
      result.load_rate = load_rate;
      result.load_phase = load_phase;
      result.load_freq = load_freq;
      result.load_gain = load_gain;
      result.load_enable = load_enable;
      result.load_offset = load_offset;
      result.enable = enable;
      result.delay_int = delay_int;
      result.delay_frac = delay_frac;
      result.rate = rate;
      result.phase = phase;
      result.freq = freq;
      result.gain_i = gain_i;
      result.gain_q = gain_q;
      result.step_i = step_i;
      result.step_q = step_q;
      result.ramp = ramp;
      result.offset0 = offset0;
      result.offset1 = offset1;
      result.poffset0 = poffset0;
      result.poffset1 = poffset1;
      result.reserved = reserved;
      result.time_lo = time_lo;
      result.time_hi = time_hi;
      result.control_tap = control_tap;
      result.control_flags = control_flags;
      return result;
    endfunction

    function bit [31:0] word(int index);
      bit [31:0] value;
      bit [52:0] full;
      full = {delay_int, delay_frac};
      value = '0;
      case (index)
        HCE_W_CONTROL: begin
          value[HCE_C_LD_DELAY] = load_delay;
          value[HCE_C_LD_RATE] = load_rate;
          value[HCE_C_LD_PHASE] = load_phase;
          value[HCE_C_LD_FREQ] = load_freq;
          value[HCE_C_LD_GAIN] = load_gain;
          value[HCE_C_LD_ENABLE] = load_enable;
          value[HCE_C_LD_OFFSET] = load_offset;
          value[HCE_C_ENABLE] = enable;
          value[HCE_C_TAP_MSB:HCE_C_TAP_LSB] = control_tap;
          value[HCE_C_LAST_SCENARIO:HCE_C_LAST_GROUP] = control_flags;
        end
        HCE_W_DELAY_LO: value = full[31:0];
        HCE_W_DELAY_HI: value = {11'd0, full[52:32]};
        HCE_W_RATE:     value = rate;
        HCE_W_PHASE:    value = phase;
        HCE_W_FREQ:     value = freq;
        HCE_W_GAIN:     value = {gain_q, gain_i};
        HCE_W_STEP_I:   value = step_i;
        HCE_W_STEP_Q:   value = step_q;
        HCE_W_RAMP:     value = {16'd0, ramp};
        HCE_W_OFFSET0:  value = {12'd0, offset0};
        HCE_W_OFFSET1:  value = {12'd0, offset1};
        HCE_W_POFFSET:  value = {poffset1, poffset0};
        HCE_W_RESERVED: value = reserved;
        HCE_W_TIME_LO:  value = time_lo;
        HCE_W_TIME_HI:  value = time_hi;
        default:        value = '0;
      endcase
      return value;
    endfunction
  endclass

  // ==========================================================================
  // Ideal tap trajectory
  // ==========================================================================
  // Exact delay, phase and gain of one tap from the commits the test made,
  // used to predict a tone through the taps without the reference model.
  localparam longint HCE_DMAX = (64'd1 << 53) - 1;

  class hce_tap_track;
    longint since;
    bit     enable;
    longint start;
    longint delay;
    longint rate;
    longint phase;
    longint freq;
    bit     gain_loaded;
    longint gain_time;
    longint gain_ramp;
    int     gain_start[2];
    int     gain_step[2];
    int     gain_target[2];

    static function longint clampd(longint value);
      if (value < 0)
        return 0;
      if (value > HCE_DMAX)
        return HCE_DMAX;
      return value;
    endfunction

    function new();
      since = -(64'd1 << 40);
    endfunction

    function hce_tap_track copy();
      hce_tap_track result;
      result = new();
      result.since = since;
      result.enable = enable;
      result.start = start;
      result.delay = delay;
      result.rate = rate;
      result.phase = phase;
      result.freq = freq;
      result.gain_loaded = gain_loaded;
      result.gain_time = gain_time;
      result.gain_ramp = gain_ramp;
      result.gain_start = gain_start;
      result.gain_step = gain_step;
      result.gain_target = gain_target;
      return result;
    endfunction

    function longint delay_at(longint sample);
      return clampd(delay + (sample - start) * rate);
    endfunction

    function longint phase_at(longint sample);
      return (phase + (sample - start) * freq) & 64'hFFFF_FFFF;
    endfunction

    // Accumulator G(s), modulo 2^32
    function int accumulator(longint sample, int part);
      longint value;
      if (!gain_loaded)
        return 0;
      if (sample < gain_time + gain_ramp) begin
        value = longint'(gain_start[part]) + (sample - gain_time) * longint'(gain_step[part]);
        return int'(value[31:0]);
      end
      return gain_target[part] <<< 16;
    endfunction

    function int gain(longint sample, int part);
      return accumulator(sample, part) >>> 16;
    endfunction

    function void apply(longint sample, hce_tap_record record);
      longint base_delay;
      longint base_phase;
      base_delay = record.load_delay ? record.delay() : delay_at(sample);
      base_phase = record.load_phase ? longint'(record.phase) : phase_at(sample);
      since = sample;
      if (record.load_rate)
        rate = longint'(record.rate);
      if (record.load_freq)
        freq = longint'(record.freq);
      start = sample;
      delay = base_delay;
      phase = base_phase;
      if (record.load_gain) begin
        gain_start[0] = accumulator(sample, 0);
        gain_start[1] = accumulator(sample, 1);
        gain_loaded = 1;
        gain_time = sample;
        gain_ramp = longint'(record.ramp);
        gain_step[0] = record.step_i;
        gain_step[1] = record.step_q;
        gain_target[0] = int'(record.gain_i);
        gain_target[1] = int'(record.gain_q);
      end
      if (record.load_enable)
        enable = record.enable;
    endfunction

    // Step that ends a ramp of length n starting at sample on the target
    function int ramp_step(longint sample, int part, int target, int length);
      longint difference;
      if (length == 0)
        return 0;
      difference = (longint'(target) <<< 16) - longint'(accumulator(sample, part));
      return int'(difference / length);
    endfunction
  endclass

  // ==========================================================================
  // Test base
  // ==========================================================================
  virtual class hce_test_base;
    string         name;
    hce_env        env;
    hce_scoreboard scoreboard;
    bit [31:0]     staged[12][16];
    hce_tap_record staged_record[12];
    hce_tap_track  track[12];
    hce_tap_track  history[12][$];
    int            attenuation[2];
    int            window;
    int            order;
    int            commit_lead;
    longint        pending_time;

    function new(string name, hce_env env);
      this.name = name;
      this.env = env;
      scoreboard = env.scoreboard;
      for (int tap = 0; tap < 12; tap++) begin
        track[tap] = new();
        history[tap].push_back(track[tap]);
      end
      commit_lead = HCE_COMMIT_LEAD;
      pending_time = -1;
    endfunction

    pure virtual task body();

    virtual function longint clock_limit();
      return 200000;
    endfunction

    task run();
      env.watchdog.limit = clock_limit();
      fork
        env.run();
      join_none
      reset($urandom_range(8, 2));
      body();
      drain();
      scoreboard.finish(name);
    endtask

    // ------------------------------------------------------------------------
    // Time
    // ------------------------------------------------------------------------
    function longint now();
      return env.timebase.k;
    endfunction

    task clocks(int count);
      env.clocks(count);
    endtask

    task until_clock(longint k);
      while (now() < k)
        @(env.stepped);
    endtask

    // Until output sample s has been compared
    task until_output(longint sample);
      until_clock(sample / 4 + env.latency + 2);
    endtask

    function longint plan(int clocks_ahead, int lane);
      return 4 * (now() + clocks_ahead) + lane;
    endfunction

    // Keeps the lane and leaves 48 clocks for the three commit writes
    function longint ensure_lead(longint time_value);
      if (4 * (now() + 48) + commit_lead <= time_value)
        return time_value;
      return plan(49 + commit_lead / 4, int'(time_value % 4));
    endfunction

    task drain();
      int count;
      while (env.axi.busy() && count < 10000) begin
        @(env.stepped);
        count++;
      end
      clocks(env.latency + 8);
    endtask

    // ------------------------------------------------------------------------
    // Reset
    // ------------------------------------------------------------------------
    task reset(int hold_clocks);
      env.reset_dut(hold_clocks);
      forget();
    endtask

    // Shadows back to the reset state, keeping the first-clock write
    function void forget();
      hce_axi_item item;
      for (int tap = 0; tap < 12; tap++) begin
        track[tap] = new();
        history[tap].delete();
        history[tap].push_back(track[tap]);
        staged_record[tap] = null;
        for (int word = 0; word < 16; word++)
          staged[tap][word] = '0;
      end
      attenuation[0] = HCE_ATT_UNITY;
      attenuation[1] = HCE_ATT_UNITY;
      pending_time = -1;
      env.adc[0].since = 0;
      env.adc[1].since = 0;
      item = env.first_write[$];
      if (item.resp == 2'(HCE_RESP_OKAY) && item.addr >= HCE_REG_STAGE_BASE
          && item.addr <= HCE_REG_STAGE_END)
        staged[(item.addr - HCE_REG_STAGE_BASE) / 'h40][(item.addr % 'h40) / 4] = item.data;
    endfunction

    // ------------------------------------------------------------------------
    // Register access
    // ------------------------------------------------------------------------
    task wait_item(hce_axi_item item);
      int count;
      while (!item.done) begin
        @(env.stepped);
        count++;
        if (count == 5000) begin
          scoreboard.check(0, $sformatf("AXI transfer to 0x%04h completes", item.addr));
          return;
        end
      end
    endtask

    task write(bit [14:0] addr, bit [31:0] data, output hce_axi_item item,
               input bit [3:0] strb = 4'hF, input bit immediate = 0);
      item = env.axi.push_write(addr, data, strb, immediate);
      wait_item(item);
      note_write(item);
    endtask

    task write_ok(bit [14:0] addr, bit [31:0] data);
      hce_axi_item item;
      write(addr, data, item);
      scoreboard.check(item.abandoned || item.resp == 2'(HCE_RESP_OKAY),
                       $sformatf("write 0x%08h to 0x%04h gives OKAY", data, addr));
    endtask

    task read(bit [14:0] addr, output hce_axi_item item, input bit immediate = 0);
      item = env.axi.push_read(addr, immediate);
      wait_item(item);
    endtask

    task read_data(bit [14:0] addr, output bit [31:0] data);
      hce_axi_item item;
      read(addr, item);
      data = item.rdata;
    endtask

    function void note_write(hce_axi_item item);
      int port;
      if (item.abandoned || item.resp != 2'(HCE_RESP_OKAY))
        return;
      if (item.addr >= HCE_REG_STAGE_BASE && item.addr <= HCE_REG_STAGE_END)
        staged[(item.addr - HCE_REG_STAGE_BASE) / 'h40][(item.addr % 'h40) / 4] = item.data;
      for (port = 0; port < 2; port++)
        if (item.addr == hce_out_addr(port, HCE_OUT_ATTEN))
          attenuation[port] = item.data[15:0];
    endfunction

    // Writes of a record; words that already hold the value are skipped
    task stage(int tap, hce_tap_record record);
      hce_axi_item items[$];
      bit [31:0]   value;
      for (int word = 0; word < 16; word++) begin
        value = record.word(word);
        if (value != staged[tap][word])
          items.push_back(env.axi.push_write(hce_stage_addr(tap, word), value));
      end
      foreach (items[index]) begin
        wait_item(items[index]);
        note_write(items[index]);
        scoreboard.check(items[index].abandoned || items[index].resp == 2'(HCE_RESP_OKAY),
                         $sformatf("staging write 0x%04h gives OKAY", items[index].addr));
      end
      staged_record[tap] = record.copy();
    endtask

    // COMMIT_LO, COMMIT_HI and COMMIT_CTRL in order
    task commit(longint time_value, bit [11:0] mask, output hce_axi_item item,
                input bit immediate = 0);
      hce_axi_item low;
      hce_axi_item high;
      low = env.axi.push_write(HCE_REG_COMMIT_LO, time_value[31:0]);
      high = env.axi.push_write(HCE_REG_COMMIT_HI, time_value[63:32]);
      wait_item(low);
      wait_item(high);
      item = env.axi.push_write(HCE_REG_COMMIT_CTRL, {20'd0, mask}, 4'hF, immediate);
      wait_item(item);
    endtask

    // Until the last accepted commit has surely taken effect
    task wait_applied();
      if (pending_time >= 0)
        until_clock(pending_time / 4 + 8);
    endtask

    // A commit that must be accepted; the trajectories follow it
    task commit_ok(longint time_value, bit [11:0] mask);
      hce_axi_item item;
      wait_applied();
      commit(time_value, mask, item);
      if (item.abandoned)
        return;
      scoreboard.check(time_value >= 4 * item.accept_k + commit_lead,
                       $sformatf("commit at %0d planned ahead of clock %0d", time_value,
                                 item.accept_k));
      scoreboard.check(item.resp == 2'(HCE_RESP_OKAY),
                       $sformatf("commit at sample %0d accepted at clock %0d gives OKAY",
                                 time_value, item.accept_k));
      if (item.resp == 2'(HCE_RESP_OKAY)) begin
        apply_commit(time_value, mask);
        pending_time = time_value;
      end
    endtask

    // A cancelled commit leaves the trajectories as they were
    function void revert_commit(bit [11:0] mask);
      for (int tap = 0; tap < 12; tap++) begin
        if (mask[tap] && staged_record[tap] != null && history[tap].size() > 1) begin
          void'(history[tap].pop_back());
          track[tap] = history[tap][history[tap].size() - 1];
        end
      end
    endfunction

    function void apply_commit(longint time_value, bit [11:0] mask);
      for (int tap = 0; tap < 12; tap++) begin
        if (mask[tap] && staged_record[tap] != null) begin
          track[tap] = track[tap].copy();
          track[tap].apply(time_value, staged_record[tap]);
          history[tap].push_back(track[tap]);
        end
      end
    endfunction

    // Trajectory in force at a sample
    function hce_tap_track state_at(int tap, longint sample);
      for (int index = history[tap].size() - 1; index > 0; index--)
        if (history[tap][index].since <= sample)
          return history[tap][index];
      return history[tap][0];
    endfunction

    // Record that enables a tap at a fixed delay and gain
    function hce_tap_record fixed_tap(longint delay, int gain_i, int gain_q, bit [31:0] phase = 0);
      hce_tap_record record;
      record = new();
      record.clear();
      record.load_all();
      record.enable = 1;
      record.set_delay(delay);
      record.phase = phase;
      record.gain_i = 16'(gain_i);
      record.gain_q = 16'(gain_q);
      return record;
    endfunction

    function hce_tap_record disabled_tap();
      hce_tap_record record;
      record = new();
      record.clear();
      record.load_enable = 1;
      return record;
    endfunction

    task read_config();
      bit [31:0] value;
      read_data(HCE_REG_CONFIG, value);
      window = value[23:16];
      order = value[31:24];
      read_data(HCE_REG_COMMIT_LEAD, value);
      commit_lead = value;
    endtask

    // ------------------------------------------------------------------------
    // Checks without the model
    // ------------------------------------------------------------------------
    // Tone through the tracked taps
    function void ideal_output(int port, longint sample, output real out_i, output real out_q);
      hce_tap_track state;
      real x_i;
      real x_q;
      real gain_i;
      real gain_q;
      real angle;
      real c_i;
      real c_q;
      real scale;
      out_i = 0.0;
      out_q = 0.0;
      for (int tap = 0; tap < 12; tap++) begin
        state = state_at(tap, sample);
        if (!state.enable)
          continue;
        env.adc[port].stimulus.ideal(real'(sample) - real'(state.delay_at(sample)) / 1099511627776.0,
                                     x_i, x_q);
        angle = 6.283185307179586 * real'(state.phase_at(sample)) / 4294967296.0;
        gain_i = real'(state.gain(sample, 0)) / 16384.0;
        gain_q = real'(state.gain(sample, 1)) / 16384.0;
        c_i = gain_i * $cos(angle) - gain_q * $sin(angle);
        c_q = gain_i * $sin(angle) + gain_q * $cos(angle);
        out_i += 16.0 * (c_i * x_i - c_q * x_q);
        out_q += 16.0 * (c_i * x_q + c_q * x_i);
      end
      scale = real'(attenuation[port]) / 32768.0;
      out_i = out_i * scale;
      out_q = out_q * scale;
      if (out_i > 32767.0) out_i = 32767.0;
      if (out_i < -32768.0) out_i = -32768.0;
      if (out_q > 32767.0) out_q = 32767.0;
      if (out_q < -32768.0) out_q = -32768.0;
    endfunction

    // Every enabled tap reads inputs taken since the stimulus was set
    function bit ideal_known(int port, longint sample);
      hce_tap_track state;
      for (int tap = 0; tap < 12; tap++) begin
        state = state_at(tap, sample);
        if (state.enable && sample - (state.delay_at(sample) >> 40) - window - 2 < env.adc[port].since)
          return 0;
      end
      return 1;
    endfunction

    // Relative rms error of the captured outputs against the tone prediction
    function void check_ideal(longint first, longint last, real tolerance, string what);
      real    error;
      real    signal;
      real    out_i;
      real    out_q;
      real    ratio;
      longint sample;
      int     count;
      for (int port = 0; port < 2; port++) begin
        error = 0.0;
        signal = 0.0;
        count = 0;
        for (int index = 0; index < env.dac.captured[port].size(); index++) begin
          for (int lane = 0; lane < 4; lane++) begin
            sample = 4 * env.dac.captured[port][index].m + lane;
            if (sample < first || sample > last || !ideal_known(port, sample))
              continue;
            ideal_output(port, sample, out_i, out_q);
            error += (env.dac.captured[port][index].i[lane] - out_i) ** 2
                   + (env.dac.captured[port][index].q[lane] - out_q) ** 2;
            signal += out_i ** 2 + out_q ** 2;
            count++;
          end
        end
        if (count == 0) begin
          scoreboard.check(0, $sformatf("%s: output %0d captured samples %0d to %0d", what, port,
                                        first, last));
          continue;
        end
        ratio = $sqrt(error / count) / ($sqrt(signal / count) + 1.0e-9);
        $display("ideal %s output %0d samples %0d-%0d: rms %0.2f error %0.3f (ratio %0.5f)", what,
                 port, first, last, $sqrt(signal / count), $sqrt(error / count), ratio);
        scoreboard.check($sqrt(error / count) <= tolerance * $sqrt(signal / count) + 4.0,
                         $sformatf("%s: output %0d follows the ideal tap response (ratio %0.4f)",
                                   what, port, ratio));
      end
    endfunction

    // ------------------------------------------------------------------------
    // Stimulus and tap helpers
    // ------------------------------------------------------------------------
    function void random_tones(int port, int max_freq = 314572);
      hce_stimulus stimulus;
      stimulus = env.adc[port].stimulus;
      if (!stimulus.randomize_as(HCE_STIM_TONES))
        $fatal(1, "stimulus randomize failed");
      for (int t = 0; t < 4; t++)
        if (stimulus.tone_freq[t] > max_freq || stimulus.tone_freq[t] < -max_freq)
          stimulus.tone_freq[t] = stimulus.tone_freq[t] % max_freq;
      stimulus_changed(port);
    endfunction

    // Words driven from the next edge on carry the new stimulus
    function void stimulus_changed(int port);
      env.adc[port].since = 4 * (now() + 2);
    endfunction

    function void tones_both(int max_freq = 314572);
      random_tones(0, max_freq);
      random_tones(1, max_freq);
    endfunction

    function longint mu_delay(int integer_part, int mu, bit random_low = 1);
      longint value;
      value = (longint'(integer_part) << 40) | (longint'(mu) << 24);
      if (random_low)
        value |= longint'($urandom_range(24'hFF_FFFF));
      return value;
    endfunction

    // Earliest output sample whose window is filled for every enabled tap
    function longint settled(longint from);
      longint delay;
      longint result;
      result = from;
      for (int tap = 0; tap < 12; tap++) begin
        if (!state_at(tap, from).enable)
          continue;
        delay = (state_at(tap, from).delay_at(from) >> 40) + window + 4;
        if (delay > result)
          result = delay;
      end
      return result;
    endfunction

    // Waits for the outputs up to sample last and compares them with the
    // tone prediction from sample first on
    task ideal_window(longint first, longint last, string what, real tolerance = HCE_TOLERANCE);
      until_output(last);
      check_ideal(settled(first), last, tolerance, what);
    endtask

    function int random_gain(int low, int high);
      int value;
      value = $urandom_range(high, low);
      return ($urandom_range(1) == 1) ? -value : value;
    endfunction
    function void capture(bit enable);
      env.dac.capture = enable;
      if (enable)
        env.dac.clear_capture();
    endfunction
  endclass

endpackage
