// ============================================================================
// hce_cir_tb_pkg.sv  Testbench classes of the CIR accumulator top
// ============================================================================

`timescale 1ps/1ps

package hce_cir_tb_pkg;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  localparam int HCE_CIR_OKAY   = 0;
  localparam int HCE_CIR_SLVERR = 2;

  import "DPI-C" function void hce_cir_model_reset();
  import "DPI-C" function void hce_cir_model_adc(input longint m,
                                                 input int i0, input int i1, input int i2, input int i3,
                                                 input int q0, input int q1, input int q2, input int q3);
  import "DPI-C" function void hce_cir_model_trigger(input longint t);
  import "DPI-C" function int  hce_cir_model_write(input longint k, input int addr, input int data,
                                                   input int strb);
  import "DPI-C" function int  hce_cir_model_read(input longint k, input int addr, output int data);
  import "DPI-C" function int  hce_cir_model_irq(input longint x);
  import "DPI-C" function int  hce_cir_model_run(output longint t0, output longint m_last,
                                                 output longint d);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam bit [14:0] HCE_CIR_ID          = 15'h0000;
  localparam bit [14:0] HCE_CIR_LEADS       = 15'h0004;
  localparam bit [14:0] HCE_CIR_DONE_FIXED  = 15'h0008;
  localparam bit [14:0] HCE_CIR_CTRL        = 15'h0010;
  localparam bit [14:0] HCE_CIR_STATE       = 15'h0014;
  localparam bit [14:0] HCE_CIR_STATUS      = 15'h0020;
  localparam bit [14:0] HCE_CIR_IRQ_EN      = 15'h0024;
  localparam bit [14:0] HCE_CIR_COUNT_LO    = 15'h0030;
  localparam bit [14:0] HCE_CIR_COUNT_HI    = 15'h0034;
  localparam bit [14:0] HCE_CIR_TRIG_LO     = 15'h0038;
  localparam bit [14:0] HCE_CIR_TRIG_HI     = 15'h003C;
  localparam bit [14:0] HCE_CIR_CODE_LEN    = 15'h0040;
  localparam bit [14:0] HCE_CIR_SPACING     = 15'h0044;
  localparam bit [14:0] HCE_CIR_SYMBOLS     = 15'h0048;
  localparam bit [14:0] HCE_CIR_NOISE_WIN   = 15'h004C;
  localparam bit [14:0] HCE_CIR_SEARCH      = 15'h0050;
  localparam bit [14:0] HCE_CIR_THRESH      = 15'h0054;
  localparam bit [14:0] HCE_CIR_START_LO    = 15'h0058;
  localparam bit [14:0] HCE_CIR_START_HI    = 15'h005C;
  localparam bit [14:0] HCE_CIR_CODE0       = 15'h0060;
  localparam bit [14:0] HCE_CIR_RESULT      = 15'h0080;
  localparam bit [14:0] HCE_CIR_SCALE       = 15'h0084;
  localparam bit [14:0] HCE_CIR_PEAK_INDEX  = 15'h0090;
  localparam bit [14:0] HCE_CIR_EDGE_INDEX  = 15'h00AC;
  localparam bit [14:0] HCE_CIR_EDGE_FRAC   = 15'h00C0;
  localparam bit [14:0] HCE_CIR_TS_HI       = 15'h00CC;
  localparam bit [14:0] HCE_CIR_WINDOW      = 15'h4000;

  localparam bit [31:0] HCE_CIR_ID_VALUE    = 32'h4843_4952;
  localparam bit [31:0] HCE_CIR_LEADS_VALUE = 32'h0000_0808;
  localparam int        HCE_CIR_LEAD        = 8;

  // CTRL fields
  localparam int HCE_CIR_START_NOW     = 1;
  localparam int HCE_CIR_START_AT_TIME = 2;
  localparam int HCE_CIR_START_TRIGGER = 3;
  localparam int HCE_CIR_ABORT         = 32'h10;

  // STATUS bits
  localparam int HCE_CIR_FLAG_DONE   = 0;
  localparam int HCE_CIR_FLAG_BUSY   = 1;
  localparam int HCE_CIR_FLAG_CONFIG = 2;
  localparam int HCE_CIR_FLAG_LATE   = 3;
  localparam int HCE_CIR_FLAG_TRIG   = 4;

  // Phases
  localparam int HCE_CIR_IDLE       = 0;
  localparam int HCE_CIR_ARMED      = 1;
  localparam int HCE_CIR_ACCUMULATE = 2;
  localparam int HCE_CIR_CORRELATE  = 3;
  localparam int HCE_CIR_DETECT     = 4;
  localparam int HCE_CIR_DONE       = 5;

  localparam int HCE_CIR_TAPS        = 2048;
  localparam int HCE_CIR_PRINT_LIMIT = 10;

  // A B response leaves at E(k + 4) at the earliest and read data at E(k + 5),
  // so their handshakes are seen at E(k + 5) and E(k + 6) or later
  localparam int HCE_CIR_B_LATENCY_MIN = 5;
  localparam int HCE_CIR_R_LATENCY_MIN = 6;

  // irq follows STATUS & IRQ_EN from E(x + 1) to E(x + 6), seen one edge later
  localparam int HCE_CIR_IRQ_DELAY_MIN = 1;
  localparam int HCE_CIR_IRQ_DELAY_MAX = 6;

  function automatic int hce_cir_sext12(logic [11:0] value);
    return int'($signed(value));
  endfunction

  function automatic string hce_cir_phase_name(int phase);
    case (phase)
      HCE_CIR_IDLE:       return "IDLE";
      HCE_CIR_ARMED:      return "ARMED";
      HCE_CIR_ACCUMULATE: return "ACCUMULATE";
      HCE_CIR_CORRELATE:  return "CORRELATE";
      HCE_CIR_DETECT:     return "DETECT";
      HCE_CIR_DONE:       return "DONE";
      default:            return $sformatf("phase %0d", phase);
    endcase
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  class hce_cir_scoreboard;
    int unsigned write_compared;
    int unsigned read_compared;
    int unsigned resp_mismatches;
    int unsigned data_mismatches;
    int unsigned latency_errors;
    int unsigned irq_compared;
    int unsigned irq_mismatches;
    int unsigned protocol_errors;
    int unsigned checks;
    int unsigned check_failures;
    int unsigned abandoned;
    int unsigned window_reads;
    int unsigned result_sets;
    int unsigned arithmetic_checks;

    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        check_failures++;
        if (check_failures <= HCE_CIR_PRINT_LIMIT)
          $error("check failed: %s", what);
      end
    endfunction

    function void protocol(string what);
      protocol_errors++;
      if (protocol_errors <= HCE_CIR_PRINT_LIMIT)
        $error("protocol: %s", what);
    endfunction

    function int unsigned failures();
      return resp_mismatches + data_mismatches + latency_errors + irq_mismatches
             + protocol_errors + check_failures;
    endfunction

    function void summary();
      $display("scoreboard: writes %0d reads %0d compared, response mismatches %0d, data mismatches %0d, latency errors %0d",
               write_compared, read_compared, resp_mismatches, data_mismatches, latency_errors);
      $display("scoreboard: irq %0d compared %0d bad, checks %0d failed %0d, protocol %0d, abandoned %0d",
               irq_compared, irq_mismatches, checks, check_failures, protocol_errors, abandoned);
      $display("scoreboard: result sets %0d, %0d of them worked out from the CIR, window reads %0d",
               result_sets, arithmetic_checks, window_reads);
    endfunction

    function void finish(string name);
      summary();
      if (write_compared == 0 || read_compared == 0 || checks == 0)
        $fatal(1, "TEST FAILED %s: no response, read or test check was made", name);
      if (irq_compared == 0)
        $fatal(1, "TEST FAILED %s: irq was never compared", name);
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
  class hce_cir_timebase;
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
  // Run configuration
  // ==========================================================================
  // Size and spacing are drawn by the solver. The fields whose range hangs on
  // P are filled after it, which keeps the constraints plain.
  class hce_cir_config;
    rand int unsigned code_len;
    rand int unsigned spacing;
    rand int unsigned zero_percent;
    rand int unsigned search_kind;
    rand int unsigned noise_kind;
    rand int unsigned symbols_kind;

    int unsigned symbols;
    int unsigned noise_start;
    int unsigned noise_log;
    int unsigned search;
    int unsigned noise_factor;
    int unsigned peak_factor;
    int          code[127];
    bit [1:0]    code_bits[127];
    longint      start_time;
    int          start_mode;
    longint      start_k;

    // Largest P and N P of a drawn run, to keep simulation time small
    int unsigned max_period;
    int unsigned max_samples;

    constraint c_size {
      code_len inside {[1:127]};
      spacing inside {[1:16]};
      code_len * spacing inside {[16:512]};
      code_len * spacing * 4 <= max_period;
    }
    constraint c_kinds {
      zero_percent inside {[0:40]};
      search_kind < 4;
      noise_kind < 4;
      symbols_kind < 4;
    }

    function new();
      max_period = 2048;
      max_samples = 4096;
      set_reset_values();
    endfunction

    function void set_reset_values();
      code_len = 1;
      spacing = 16;
      symbols = 1;
      noise_start = 0;
      noise_log = 0;
      search = 1;
      noise_factor = 16'h0300;
      peak_factor = 8'h40;
      foreach (code[i]) begin
        code[i] = 0;
        code_bits[i] = 2'b00;
      end
      start_time = 0;
    endfunction

    function int unsigned period();
      return 4 * code_len * spacing;
    endfunction

    function int unsigned search_limit();
      return (period() / 2 < 1023) ? period() / 2 : 1023;
    endfunction

    function int unsigned log_limit();
      int unsigned result;
      result = 0;
      while (result < 10 && (1 << (result + 1)) <= period())
        result++;
      return result;
    endfunction

    function void set_code(int index, int value);
      code[index] = value;
      case (value)
        1:       code_bits[index] = 2'b01;
        -1:      code_bits[index] = 2'b11;
        default: code_bits[index] = ($urandom_range(1) == 1) ? 2'b10 : 2'b00;
      endcase
    endfunction

    function void random_code();
      for (int i = 0; i < 127; i++) begin
        if ($urandom_range(99) < zero_percent)
          set_code(i, 0);
        else
          set_code(i, ($urandom_range(1) == 1) ? 1 : -1);
      end
    endfunction

    function void post_randomize();
      int unsigned most;
      random_code();

      most = max_samples / period();
      if (most < 1)
        most = 1;
      case (symbols_kind)
        0:       symbols = 1;
        1:       symbols = most;
        default: symbols = $urandom_range(most, 1);
      endcase

      case (search_kind)
        0:       search = search_limit();
        1:       search = $urandom_range(8, 1);
        default: search = $urandom_range(search_limit(), 1);
      endcase

      noise_log = $urandom_range(log_limit());
      noise_start = (noise_kind == 0) ? period() - $urandom_range(1 << noise_log, 1)
                                      : $urandom_range(period() - 1);
      case (noise_kind)
        0:       noise_factor = $urandom_range(65535);
        1:       noise_factor = $urandom_range(2048, 256);
        default: noise_factor = $urandom_range(1024);
      endcase
      peak_factor = (noise_kind == 3) ? $urandom_range(255) : $urandom_range(128, 16);
    endfunction

    // Valid sizes for a directed run
    function void set_size(int unsigned k, int unsigned s, int unsigned n);
      code_len = k;
      spacing = s;
      symbols = n;
      if (search > search_limit())
        search = search_limit();
      if (search == 0)
        search = 1;
      if (noise_log > log_limit())
        noise_log = log_limit();
      if (noise_start >= period())
        noise_start = period() - 1;
    endfunction

    function bit valid();
      return code_len >= 1 && code_len <= 127 && spacing >= 1 && spacing <= 16
             && period() >= 64 && period() <= 2048 && symbols >= 1 && symbols <= 4096
             && noise_start < period() && noise_log <= 10 && (1 << noise_log) <= period()
             && search >= 1 && search <= search_limit() && noise_factor <= 65535
             && peak_factor <= 255;
    endfunction

    function bit [31:0] word(bit [14:0] addr);
      bit [31:0] value;
      value = '0;
      case (addr)
        HCE_CIR_CODE_LEN:  value = code_len & 'h7F;
        HCE_CIR_SPACING:   value = spacing & 'h1F;
        HCE_CIR_SYMBOLS:   value = symbols & 'h1FFF;
        HCE_CIR_NOISE_WIN: value = (noise_start & 'h7FF) | ((noise_log & 'hF) << 16);
        HCE_CIR_SEARCH:    value = search & 'h3FF;
        HCE_CIR_THRESH:    value = (noise_factor & 'hFFFF) | ((peak_factor & 'hFF) << 16);
        HCE_CIR_START_LO:  value = start_time[31:0];
        HCE_CIR_START_HI:  value = start_time[63:32];
        default: begin
          if (addr >= HCE_CIR_CODE0 && addr < HCE_CIR_CODE0 + 32) begin
            for (int entry = 0; entry < 16; entry++)
              if (16 * ((addr - HCE_CIR_CODE0) / 4) + entry < 127)
                value[2 * entry +: 2] = code_bits[16 * ((addr - HCE_CIR_CODE0) / 4) + entry];
          end
        end
      endcase
      return value;
    endfunction

    function void registers(ref bit [14:0] addrs[$]);
      addrs.delete();
      addrs.push_back(HCE_CIR_CODE_LEN);
      addrs.push_back(HCE_CIR_SPACING);
      addrs.push_back(HCE_CIR_SYMBOLS);
      addrs.push_back(HCE_CIR_NOISE_WIN);
      addrs.push_back(HCE_CIR_SEARCH);
      addrs.push_back(HCE_CIR_THRESH);
      for (int index = 0; index < 8; index++)
        addrs.push_back(15'(HCE_CIR_CODE0 + 4 * index));
    endfunction

    function string describe();
      return $sformatf("K %0d S %0d P %0d N %0d NS %0d NL %0d W %0d NF %0d PF %0d",
                       code_len, spacing, period(), symbols, noise_start, noise_log, search,
                       noise_factor, peak_factor);
    endfunction

    function hce_cir_config copy();
      hce_cir_config result;
      result = new();
      result.code_len = code_len;
      result.spacing = spacing;
      result.symbols = symbols;
      result.noise_start = noise_start;
      result.noise_log = noise_log;
      result.search = search;
      result.noise_factor = noise_factor;
      result.peak_factor = peak_factor;
      result.code = code;
      result.code_bits = code_bits;
      result.start_time = start_time;
      result.start_mode = start_mode;
      result.start_k = start_k;
      result.max_period = max_period;
      result.max_samples = max_samples;
      return result;
    endfunction
  endclass

  // ==========================================================================
  // Received signal
  // ==========================================================================
  typedef enum int {
    HCE_CIR_STIM_PREAMBLE,
    HCE_CIR_STIM_NOISE,
    HCE_CIR_STIM_ZERO,
    HCE_CIR_STIM_CONSTANT,
    HCE_CIR_STIM_FULL_CODE
  } hce_cir_stim_e;

  // The preamble repeats with period P on the sample count, so every start
  // time sees the same symbol. Path delays are sample positions within the
  // period, and a path at position a gives its peak at tau = (a - t0) mod P.
  class hce_cir_channel;
    rand int unsigned paths;
    rand int unsigned path_delay[4];
    rand int          path_i[4];
    rand int          path_q[4];
    rand int unsigned pulse_width;
    rand int unsigned noise;

    hce_cir_stim_e kind;
    int            period;
    int            wave_i[];
    int            wave_q[];
    int            constant_i;
    int            constant_q;
    int            full_sign;

    constraint c_paths {
      paths inside {[1:4]};
      pulse_width inside {[1:3]};
      noise dist {0 :/ 20, [1:16] :/ 40, [17:400] :/ 40};
      foreach (path_delay[p]) path_delay[p] < 2048;
      foreach (path_i[p]) path_i[p] inside {[-1500:1500]};
      foreach (path_q[p]) path_q[p] inside {[-1500:1500]};
    }

    function new();
      kind = HCE_CIR_STIM_ZERO;
      period = 64;
      full_sign = 1;
    endfunction

    // The first path is the strongest, so the peak sits near its delay
    function void post_randomize();
      for (int p = 1; p < 4; p++) begin
        path_i[p] = path_i[p] / 4;
        path_q[p] = path_q[p] / 4;
      end
      if (path_i[0] >= 0 && path_i[0] < 200)
        path_i[0] += 200;
      if (path_i[0] < 0 && path_i[0] > -200)
        path_i[0] -= 200;
    endfunction

    function void build(hce_cir_config cfg);
      int shape[3];
      int position;
      int step;
      period = cfg.period();
      step = 4 * cfg.spacing;
      wave_i = new[period];
      wave_q = new[period];
      foreach (wave_i[n]) begin
        wave_i[n] = 0;
        wave_q[n] = 0;
      end
      case (pulse_width)
        1:       shape = '{0, 8, 0};
        2:       shape = '{0, 8, 5};
        default: shape = '{3, 8, 5};
      endcase
      if (kind == HCE_CIR_STIM_FULL_CODE) begin
        for (int n = 0; n < period; n++) begin
          case (cfg.code[n / step] * full_sign)
            1:       wave_i[n] = 2047;
            -1:      wave_i[n] = -2048;
            default: wave_i[n] = 0;
          endcase
          wave_q[n] = wave_i[n];
        end
        return;
      end
      for (int p = 0; p < paths; p++)
        for (int i = 0; i < cfg.code_len; i++)
          if (cfg.code[i] != 0)
            for (int tap = 0; tap < 3; tap++) begin
              position = (int'(path_delay[p]) + i * step + tap - 1 + period) % period;
              wave_i[position] += cfg.code[i] * path_i[p] * shape[tap] / 8;
              wave_q[position] += cfg.code[i] * path_q[p] * shape[tap] / 8;
            end
    endfunction

    static function int clip12(int value);
      if (value > 2047)
        return 2047;
      if (value < -2048)
        return -2048;
      return value;
    endfunction

    function void value(longint sample, output int value_i, output int value_q);
      int index;
      case (kind)
        HCE_CIR_STIM_ZERO: begin
          value_i = 0;
          value_q = 0;
        end
        HCE_CIR_STIM_CONSTANT: begin
          value_i = constant_i;
          value_q = constant_q;
        end
        HCE_CIR_STIM_NOISE: begin
          value_i = int'($urandom_range(4095)) - 2048;
          value_q = int'($urandom_range(4095)) - 2048;
        end
        default: begin
          index = int'(sample % longint'(period));
          value_i = wave_i[index];
          value_q = wave_q[index];
          if (noise > 0 && kind == HCE_CIR_STIM_PREAMBLE) begin
            value_i += int'($urandom_range(2 * noise)) - int'(noise);
            value_q += int'($urandom_range(2 * noise)) - int'(noise);
          end
          value_i = clip12(value_i);
          value_q = clip12(value_q);
        end
      endcase
    endfunction

    function void set_constant(int value_i, int value_q);
      kind = HCE_CIR_STIM_CONSTANT;
      constant_i = value_i;
      constant_q = value_q;
    endfunction

    // One noiseless path of the given amplitude at the given position
    function void set_single(hce_cir_config cfg, int delay, int value_i, int value_q, int width = 1);
      kind = HCE_CIR_STIM_PREAMBLE;
      paths = 1;
      path_delay[0] = delay;
      path_i[0] = value_i;
      path_q[0] = value_q;
      pulse_width = width;
      noise = 0;
      build(cfg);
    endfunction

    function string describe();
      case (kind)
        HCE_CIR_STIM_ZERO:      return "zero input";
        HCE_CIR_STIM_CONSTANT:  return $sformatf("constant %0d %0d", constant_i, constant_q);
        HCE_CIR_STIM_NOISE:     return "uniform noise";
        HCE_CIR_STIM_FULL_CODE: return $sformatf("full scale code, sign %0d", full_sign);
        default:                return $sformatf("preamble, %0d paths, first at %0d (%0d, %0d), width %0d, noise %0d",
                                                 paths, path_delay[0] % period, path_i[0],
                                                 path_q[0], pulse_width, noise);
      endcase
    endfunction
  endclass

  // ==========================================================================
  // ADC driver
  // ==========================================================================
  class hce_cir_adc_driver;
    virtual hce_cir_if vif;
    hce_cir_channel    channel;
    longint unsigned   words;
    int                samples_i[$];
    int                samples_q[$];

    function new(virtual hce_cir_if vif);
      this.vif = vif;
      channel = new();
    endfunction

    // Word m as the block took it at E(m). Every sample since reset is kept,
    // indexed by the sample count.
    function void to_model(longint m);
      logic [47:0] bus_i;
      logic [47:0] bus_q;
      bus_i = vif.cb.adc_i;
      bus_q = vif.cb.adc_q;
      if (m == 0) begin
        samples_i.delete();
        samples_q.delete();
      end
      for (int lane = 0; lane < 4; lane++) begin
        samples_i.push_back(hce_cir_sext12(bus_i[12 * lane +: 12]));
        samples_q.push_back(hce_cir_sext12(bus_q[12 * lane +: 12]));
      end
      hce_cir_model_adc(m,
                        hce_cir_sext12(bus_i[11:0]), hce_cir_sext12(bus_i[23:12]),
                        hce_cir_sext12(bus_i[35:24]), hce_cir_sext12(bus_i[47:36]),
                        hce_cir_sext12(bus_q[11:0]), hce_cir_sext12(bus_q[23:12]),
                        hce_cir_sext12(bus_q[35:24]), hce_cir_sext12(bus_q[47:36]));
      words++;
    endfunction

    // Word for the next edge. Before E(0) the lanes carry random values,
    // which the block must ignore.
    function void drive(longint k);
      logic [47:0] bus_i;
      logic [47:0] bus_q;
      int          value_i;
      int          value_q;
      if (k < -1) begin
        vif.adc_i <= 48'({$urandom, $urandom});
        vif.adc_q <= 48'({$urandom, $urandom});
        return;
      end
      for (int lane = 0; lane < 4; lane++) begin
        channel.value(4 * (k + 1) + lane, value_i, value_q);
        bus_i[12 * lane +: 12] = value_i[11:0];
        bus_q[12 * lane +: 12] = value_q[11:0];
      end
      vif.adc_i <= bus_i;
      vif.adc_q <= bus_q;
    endfunction
  endclass

  // ==========================================================================
  // Trigger driver
  // ==========================================================================
  class hce_cir_trigger_driver;
    virtual hce_cir_if vif;
    logic              previous;
    longint            seen[$];

    function new(virtual hce_cir_if vif);
      this.vif = vif;
      previous = 1'bx;
    endfunction

    function void reset();
      previous = 1'bx;
      seen.delete();
    endfunction

    // A rising edge first seen at E(t), with trigger time 4t. Edges in the
    // two clocks after reset are not counted, as the level before E(0) is
    // not defined by the block.
    function void sample(longint k, bit active);
      logic current;
      current = vif.cb.trigger;
      if (active && k > 0 && previous === 1'b0 && current === 1'b1) begin
        hce_cir_model_trigger(k);
        seen.push_back(k);
      end
      previous = active ? current : 1'bx;
    endfunction

    function longint last();
      return (seen.size() > 0) ? seen[$] : -1;
    endfunction
  endclass

  // ==========================================================================
  // Register shadow
  // ==========================================================================
  // Configuration registers as the accepted writes left them, and the run
  // parameters of the last start answered OKAY. Kept apart from the model,
  // so that the results can be checked against the arithmetic of the
  // specification on their own.
  class hce_cir_shadow;
    hce_cir_config current;
    hce_cir_config taken;
    hce_cir_config pending[$];

    function new();
      reset();
    endfunction

    function void reset();
      current = new();
      taken = null;
      pending.delete();
    endfunction

    function void accept(longint k, bit [14:0] addr, bit [31:0] data, bit [3:0] strb,
                         output bit starts);
      bit [14:0] word;
      int        base;
      starts = 0;
      if (strb != 4'hF)
        return;
      word = addr & 15'h7FFC;
      case (word)
        HCE_CIR_CODE_LEN:  current.code_len = data[6:0];
        HCE_CIR_SPACING:   current.spacing = data[4:0];
        HCE_CIR_SYMBOLS:   current.symbols = data[12:0];
        HCE_CIR_NOISE_WIN: begin
          current.noise_start = data[10:0];
          current.noise_log = data[19:16];
        end
        HCE_CIR_SEARCH:    current.search = data[9:0];
        HCE_CIR_THRESH: begin
          current.noise_factor = data[15:0];
          current.peak_factor = data[23:16];
        end
        HCE_CIR_START_LO:  current.start_time[31:0] = data;
        HCE_CIR_START_HI:  current.start_time[63:32] = data;
        HCE_CIR_CTRL: begin
          if (!data[4] && data[1:0] != 2'b00) begin
            starts = 1;
            current.start_mode = data[1:0];
            current.start_k = k;
            pending.push_back(current.copy());
          end
        end
        default: begin
          if (word >= HCE_CIR_CODE0 && word < HCE_CIR_CODE0 + 32) begin
            base = 16 * ((word - HCE_CIR_CODE0) / 4);
            for (int entry = 0; entry < 16 && base + entry < 127; entry++)
              case (data[2 * entry +: 2])
                2'b01:   current.code[base + entry] = 1;
                2'b11:   current.code[base + entry] = -1;
                default: current.code[base + entry] = 0;
              endcase
          end
        end
      endcase
    endfunction

    // Starts answer in order, so each answer takes the oldest snapshot
    function void respond(bit starts, bit [1:0] resp);
      hce_cir_config snapshot;
      if (!starts || pending.size() == 0)
        return;
      snapshot = pending.pop_front();
      if (resp == 2'(HCE_CIR_OKAY))
        taken = snapshot;
    endfunction
  endclass

  // ==========================================================================
  // AXI4-Lite master
  // ==========================================================================
  class hce_cir_axi_item;
    bit        write;
    bit [14:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    longint    not_before;
    bit        immediate;

    int        address_wait;
    int        data_wait;
    bit        address_shown;
    bit        data_shown;
    bit        address_done;
    bit        data_done;
    longint    address_k;
    longint    data_k;

    bit        accepted;
    longint    accept_k;
    int        expected_resp;
    int        expected_data;

    bit        done;
    bit        abandoned;
    bit        starts;
    bit [1:0]  resp;
    bit [31:0] rdata;
    longint    response_k;

    function new(bit write, bit [14:0] addr, bit [31:0] data, bit [3:0] strb);
      this.write = write;
      this.addr = addr;
      this.data = data;
      this.strb = strb;
      not_before = -1;
    endfunction

    function string describe();
      if (write)
        return $sformatf("write 0x%04h data 0x%08h strb %b", addr, data, strb);
      return $sformatf("read 0x%04h", addr);
    endfunction
  endclass

  // Valid delays are drawn per request on AW, W and AR, so the address of a
  // write may lead its data, follow it or come with it. Ready lines are drawn
  // per clock, with long holds in stress mode. In burst mode every delay is
  // zero and both ready lines stay high.
  class hce_cir_axi_master;
    virtual hce_cir_if  vif;
    hce_cir_scoreboard  scoreboard;
    hce_cir_shadow      shadow;
    hce_cir_axi_item    write_queue[$];
    hce_cir_axi_item    read_queue[$];
    hce_cir_axi_item    writes_open[$];
    hce_cir_axi_item    writes_accepted[$];
    hce_cir_axi_item    reads_accepted[$];
    hce_cir_axi_item    accepted_log[$];
    bit                 keep_log;

    int                 wait_max;
    int                 ready_percent;
    int                 hold_percent;
    int                 hold_max;
    int                 b_hold;
    int                 r_hold;
    bit                 burst;
    bit                 b_held;
    bit                 r_held;
    bit                 accepting;

    int unsigned        address_first;
    int unsigned        data_first;
    int unsigned        together;
    int unsigned        b_low_clocks;
    int unsigned        r_low_clocks;
    longint             last_write_k;
    longint             last_read_k;
    bit                 trace;

    function new(virtual hce_cir_if vif, hce_cir_scoreboard scoreboard);
      this.vif = vif;
      this.scoreboard = scoreboard;
      shadow = new();
      wait_max = 3;
      ready_percent = 70;
      hold_percent = 0;
      hold_max = 30;
      last_write_k = -(64'd1 << 40);
      last_read_k = -(64'd1 << 40);
      trace = $test$plusargs("AXI_TRACE");
    endfunction

    function void set_random(int delay_max, int percent, int holds = 0);
      burst = 0;
      wait_max = delay_max;
      ready_percent = percent;
      hold_percent = holds;
    endfunction

    function void set_burst(bit on);
      burst = on;
    endfunction

    function void plan(hce_cir_axi_item item);
      if (burst || item.immediate) begin
        item.address_wait = 0;
        item.data_wait = 0;
        return;
      end
      item.address_wait = (wait_max > 0) ? $urandom_range(wait_max) : 0;
      item.data_wait = (wait_max > 0) ? $urandom_range(wait_max) : 0;
    endfunction

    function void abandon(hce_cir_axi_item item);
      if (item == null || item.done)
        return;
      item.abandoned = 1;
      item.done = 1;
      scoreboard.abandoned++;
    endfunction

    function void abandon_all(ref hce_cir_axi_item items[$]);
      foreach (items[index])
        abandon(items[index]);
      items.delete();
    endfunction

    function void reset();
      shadow.reset();
      abandon_all(write_queue);
      abandon_all(read_queue);
      abandon_all(writes_open);
      abandon_all(writes_accepted);
      abandon_all(reads_accepted);
      b_hold = 0;
      r_hold = 0;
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

    // The request valids drop with rst_n, as a master in the same reset
    // domain would drop them
    task watch_reset();
      forever begin
        @(negedge vif.rst_n);
        vif.s_axi_awvalid <= 1'b0;
        vif.s_axi_wvalid <= 1'b0;
        vif.s_axi_arvalid <= 1'b0;
        vif.s_axi_bready <= 1'b0;
        vif.s_axi_rready <= 1'b0;
      end
    endtask

    // ------------------------------------------------------------------------
    // Handshakes seen at edge k, writes before reads
    // ------------------------------------------------------------------------
    function hce_cir_axi_item first_without_address();
      foreach (writes_open[index])
        if (!writes_open[index].address_done)
          return writes_open[index];
      return null;
    endfunction

    function hce_cir_axi_item first_without_data();
      foreach (writes_open[index])
        if (!writes_open[index].data_done)
          return writes_open[index];
      return null;
    endfunction

    function void accept_write(hce_cir_axi_item item, longint k, bit active);
      item.accepted = 1;
      item.accept_k = k;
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
        $display("axi: %s accepted at clock %0d", item.describe(), k);
      if (keep_log)
        accepted_log.push_back(item);
      if (active) begin
        item.expected_resp = hce_cir_model_write(k, int'(item.addr), int'(item.data),
                                                 int'(item.strb));
        shadow.accept(k, item.addr, item.data, item.strb, item.starts);
      end else
        scoreboard.protocol($sformatf("%s accepted at clock %0d before E(0)", item.describe(), k));
    endfunction

    function void write_response(hce_cir_axi_item item, longint k);
      item.resp = vif.cb.s_axi_bresp;
      item.response_k = k;
      shadow.respond(item.starts, item.resp);
      scoreboard.write_compared++;
      if (k - item.accept_k < HCE_CIR_B_LATENCY_MIN) begin
        scoreboard.latency_errors++;
        if (scoreboard.latency_errors <= HCE_CIR_PRINT_LIMIT)
          $error("B response at clock %0d for the %s accepted at %0d", k, item.describe(),
                 item.accept_k);
      end
      if (int'(item.resp) != item.expected_resp) begin
        scoreboard.resp_mismatches++;
        if (scoreboard.resp_mismatches <= HCE_CIR_PRINT_LIMIT)
          $error("BRESP mismatch: %s accepted at clock %0d, expected %0d, seen %0d",
                 item.describe(), item.accept_k, item.expected_resp, item.resp);
      end
      item.done = 1;
    endfunction

    function void accept_read(hce_cir_axi_item item, longint k, bit active);
      int data;
      item.accepted = 1;
      item.address_done = 1;
      item.accept_k = k;
      if (last_read_k == k)
        scoreboard.protocol($sformatf("two reads accepted at clock %0d", k));
      last_read_k = k;
      if (trace)
        $display("axi: %s accepted at clock %0d", item.describe(), k);
      if (keep_log)
        accepted_log.push_back(item);
      if (active) begin
        item.expected_resp = hce_cir_model_read(k, int'(item.addr), data);
        item.expected_data = data;
      end else begin
        scoreboard.protocol($sformatf("%s accepted at clock %0d before E(0)", item.describe(), k));
      end
    endfunction

    function void read_response(hce_cir_axi_item item, longint k);
      item.resp = vif.cb.s_axi_rresp;
      item.rdata = vif.cb.s_axi_rdata;
      item.response_k = k;
      scoreboard.read_compared++;
      if (k - item.accept_k < HCE_CIR_R_LATENCY_MIN) begin
        scoreboard.latency_errors++;
        if (scoreboard.latency_errors <= HCE_CIR_PRINT_LIMIT)
          $error("R response at clock %0d for the %s accepted at %0d", k, item.describe(),
                 item.accept_k);
      end
      if (int'(item.resp) != item.expected_resp) begin
        scoreboard.resp_mismatches++;
        if (scoreboard.resp_mismatches <= HCE_CIR_PRINT_LIMIT)
          $error("RRESP mismatch: %s accepted at clock %0d, expected %0d, seen %0d",
                 item.describe(), item.accept_k, item.expected_resp, item.resp);
      end
      if ((item.addr & 15'h7FFC) == HCE_CIR_COUNT_LO)
        scoreboard.check(item.rdata == 32'(4 * item.accept_k),
                         $sformatf("COUNT_LO 0x%08h read at clock %0d", item.rdata, item.accept_k));
      if (item.rdata !== item.expected_data) begin
        scoreboard.data_mismatches++;
        if (scoreboard.data_mismatches <= HCE_CIR_PRINT_LIMIT)
          $error("read data mismatch: %s accepted at clock %0d, expected 0x%08h, seen 0x%08h",
                 item.describe(), item.accept_k, item.expected_data, item.rdata);
      end
      item.done = 1;
    endfunction

    function void sample(longint k, bit active);
      hce_cir_axi_item item;

      // Write address and data
      if (vif.cb.s_axi_awvalid === 1'b1 && vif.cb.s_axi_awready === 1'b1) begin
        item = first_without_address();
        if (item == null) begin
          scoreboard.protocol($sformatf("AW handshake at clock %0d without a write", k));
        end else begin
          item.address_done = 1;
          item.address_k = k;
        end
      end
      if (vif.cb.s_axi_wvalid === 1'b1 && vif.cb.s_axi_wready === 1'b1) begin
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
      if (vif.cb.s_axi_bvalid === 1'b1 && vif.cb.s_axi_bready === 1'b1) begin
        if (writes_accepted.size() == 0 || writes_accepted[0].accept_k >= k)
          scoreboard.protocol($sformatf("write response at clock %0d without an accepted write", k));
        else
          write_response(writes_accepted.pop_front(), k);
      end

      // Read address
      if (vif.cb.s_axi_arvalid === 1'b1 && vif.cb.s_axi_arready === 1'b1) begin
        if (read_queue.size() == 0 || !read_queue[0].address_shown) begin
          scoreboard.protocol($sformatf("AR handshake at clock %0d without a read", k));
        end else begin
          item = read_queue.pop_front();
          accept_read(item, k, active);
          reads_accepted.push_back(item);
        end
      end

      // Read data
      if (vif.cb.s_axi_rvalid === 1'b1 && vif.cb.s_axi_rready === 1'b1) begin
        if (reads_accepted.size() == 0 || reads_accepted[0].accept_k >= k)
          scoreboard.protocol($sformatf("read data at clock %0d without an accepted read", k));
        else
          read_response(reads_accepted.pop_front(), k);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Values for the next edge, k + 1
    // ------------------------------------------------------------------------
    // A valid, once raised, stays with its payload until its handshake.
    function bit show(longint k, ref int delay, ref bit shown, input longint not_before);
      if (shown)
        return 1;
      if (k + 1 < not_before)
        return 0;
      if (delay > 0) begin
        delay--;
        return 0;
      end
      shown = 1;
      return 1;
    endfunction

    function bit next_ready(ref int hold, input bit held);
      if (held)
        return 0;
      if (burst)
        return 1;
      if (hold > 0) begin
        hold--;
        return 0;
      end
      if (hold_percent > 0 && $urandom_range(99) < hold_percent) begin
        hold = $urandom_range(hold_max, 2) - 1;
        return 0;
      end
      return $urandom_range(99) < ready_percent;
    endfunction

    // Up to two writes are open, so the address of the next write can wait
    // on the data of the one before it
    function void drive(longint k);
      hce_cir_axi_item item;
      bit              valid;
      bit              ready;

      while (write_queue.size() > 0 && writes_open.size() < 2
             && (writes_open.size() == 0 || !burst)) begin
        item = write_queue.pop_front();
        plan(item);
        writes_open.push_back(item);
      end

      item = first_without_address();
      valid = (item != null) ? show(k, item.address_wait, item.address_shown, item.not_before) : 0;
      vif.s_axi_awvalid <= valid;
      vif.s_axi_awaddr <= valid ? item.addr : 15'($urandom);
      vif.s_axi_awprot <= 3'($urandom);

      item = first_without_data();
      valid = (item != null) ? show(k, item.data_wait, item.data_shown, item.not_before) : 0;
      vif.s_axi_wvalid <= valid;
      vif.s_axi_wdata <= valid ? item.data : $urandom;
      vif.s_axi_wstrb <= valid ? item.strb : 4'($urandom);

      ready = next_ready(b_hold, b_held);
      vif.s_axi_bready <= ready;
      if (!ready)
        b_low_clocks++;

      item = (read_queue.size() > 0) ? read_queue[0] : null;
      if (item != null && !item.address_shown && item.address_wait < 0)
        plan(item);
      valid = (item != null) ? show(k, item.address_wait, item.address_shown, item.not_before) : 0;
      vif.s_axi_arvalid <= valid;
      vif.s_axi_araddr <= valid ? item.addr : 15'($urandom);
      vif.s_axi_arprot <= 3'($urandom);

      ready = next_ready(r_hold, r_held);
      vif.s_axi_rready <= ready;
      if (!ready)
        r_low_clocks++;
    endfunction

    // ------------------------------------------------------------------------
    // Requests
    // ------------------------------------------------------------------------
    // Requests made while the block is in reset are abandoned at once
    function hce_cir_axi_item push_write(bit [14:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                                         longint not_before = -1);
      hce_cir_axi_item item;
      item = new(1, addr, data, strb);
      item.not_before = not_before;
      if (accepting)
        write_queue.push_back(item);
      else
        abandon(item);
      return item;
    endfunction

    function hce_cir_axi_item push_read(bit [14:0] addr, longint not_before = -1);
      hce_cir_axi_item item;
      item = new(0, addr, 0, 4'hF);
      item.not_before = not_before;
      item.address_wait = -1;
      if (accepting)
        read_queue.push_back(item);
      else
        abandon(item);
      return item;
    endfunction

    function bit busy();
      return write_queue.size() != 0 || read_queue.size() != 0 || writes_open.size() != 0
             || writes_accepted.size() != 0 || reads_accepted.size() != 0;
    endfunction

    function bit writes_busy();
      return write_queue.size() != 0 || writes_open.size() != 0 || writes_accepted.size() != 0;
    endfunction
  endclass

  // ==========================================================================
  // Interrupt checker
  // ==========================================================================
  // irq acts at E(x + D) for a level of clock x, with one D from 1 to 6 for
  // every flag, and the level sampled at E(y) was driven at E(y - 1). Each
  // sample rules out the delays that do not explain it, so the first change
  // fixes D and every later change is held to it.
  class hce_cir_irq_checker;
    virtual hce_cir_if  vif;
    hce_cir_scoreboard  scoreboard;
    bit                 level[$];
    longint             first_k;
    bit [7:0]           candidates;
    logic               previous;
    int unsigned        changes;
    int unsigned        high_clocks;

    function new(virtual hce_cir_if vif, hce_cir_scoreboard scoreboard);
      this.vif = vif;
      this.scoreboard = scoreboard;
      for (int delay = HCE_CIR_IRQ_DELAY_MIN; delay <= HCE_CIR_IRQ_DELAY_MAX; delay++)
        candidates[delay] = 1'b1;
      first_k = 0;
    endfunction

    function void reset();
      level.delete();
    endfunction

    function bit expected(longint x);
      if (x < 0 || x >= longint'(level.size()))
        return 1'b0;
      return level[x];
    endfunction

    function string delays(bit [7:0] mask);
      string text;
      text = "";
      for (int delay = 0; delay < 8; delay++)
        if (mask[delay])
          text = {text, $sformatf(" %0d", delay)};
      return (text == "") ? " none" : text;
    endfunction

    function void sample(longint k, bit active);
      logic     seen;
      bit [7:0] left;
      seen = vif.cb.irq;
      if (!active) begin
        level.delete();
        return;
      end
      if (seen === 1'b1)
        high_clocks++;
      if (k > 0 && seen !== previous)
        changes++;
      previous = seen;
      scoreboard.irq_compared++;
      left = '0;
      for (int delay = HCE_CIR_IRQ_DELAY_MIN; delay <= HCE_CIR_IRQ_DELAY_MAX; delay++)
        if (candidates[delay] && seen === expected(k - 1 - delay))
          left[delay] = 1'b1;
      if (left == '0) begin
        scoreboard.irq_mismatches++;
        if (scoreboard.irq_mismatches <= HCE_CIR_PRINT_LIMIT)
          $error("irq %b at clock %0d matches no delay left (%s), model levels of clocks %0d to %0d:%s",
                 seen, k, delays(candidates), k - 7, k - 2, history(k));
      end else begin
        candidates = left;
      end
      level.push_back(hce_cir_model_irq(k) != 0);
    endfunction

    function string history(longint k);
      string text;
      text = "";
      for (longint x = k - 7; x <= k - 2; x++)
        text = {text, $sformatf(" %0d", expected(x))};
      return text;
    endfunction

    function void summary();
      $display("irq: delays consistent with every sample:%s, %0d changes, high for %0d clocks",
               delays(candidates), changes, high_clocks);
    endfunction
  endclass

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  class hce_cir_watchdog;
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
  class hce_cir_env;
    virtual hce_cir_if     vif;
    hce_cir_scoreboard     scoreboard;
    hce_cir_timebase       timebase;
    hce_cir_adc_driver     adc;
    hce_cir_axi_master     axi;
    hce_cir_trigger_driver trigger;
    hce_cir_irq_checker    irq;
    hce_cir_watchdog       watchdog;
    event                  stepped;

    function new(virtual hce_cir_if vif);
      this.vif = vif;
      scoreboard = new();
      timebase = new();
      adc = new(vif);
      axi = new(vif, scoreboard);
      trigger = new(vif);
      irq = new(vif, scoreboard);
      watchdog = new(200000);
    endfunction

    // rst_n falls before the first edge rather than starting low, so the
    // asynchronous reset acts on any random start state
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

    // Model calls of one clock: the ADC word, the trigger, the accepted
    // writes and reads, then the interrupt level
    function void step();
      bit was_reset;
      was_reset = timebase.in_reset;
      timebase.update(vif.cb.rst_n);
      if (timebase.in_reset && !was_reset) begin
        axi.accepting = 0;
        axi.reset();
        trigger.reset();
      end
      if (timebase.k == 0)
        hce_cir_model_reset();
      if (timebase.active)
        adc.to_model(timebase.k);
      trigger.sample(timebase.k, timebase.active);
      axi.sample(timebase.k, timebase.active);
      irq.sample(timebase.k, timebase.active);
      adc.drive(timebase.k);
      if (timebase.in_reset || timebase.k < -1)
        axi.idle();
      else
        axi.drive(timebase.k);
      watchdog.sample();
      -> stepped;
    endfunction
  endclass

  // ==========================================================================
  // Test base
  // ==========================================================================
  typedef struct {
    bit     valid;
    longint t0;
    longint m_last;
    longint d;
  } hce_cir_run_t;

  virtual class hce_cir_test_base;
    string             name;
    hce_cir_env        env;
    hce_cir_scoreboard scoreboard;
    hce_cir_config     cfg;
    int unsigned       runs_done;
    int unsigned       not_found_seen;
    int unsigned       edge_at_start_seen;
    int                last_peak;
    int                last_edge;
    int                last_scale;
    int                last_result;

    function new(string name, hce_cir_env env);
      this.name = name;
      this.env = env;
      scoreboard = env.scoreboard;
      cfg = new();
    endfunction

    pure virtual task body();

    virtual function longint clock_limit();
      return 100000;
    endfunction

    task run();
      env.watchdog.limit = clock_limit();
      fork
        env.run();
      join_none
      reset_dut($urandom_range(6, 2), 1);
      body();
      drain();
      env.irq.summary();
      $display("axi: writes address first %0d, data first %0d, together %0d; BREADY low %0d, RREADY low %0d clocks",
               env.axi.address_first, env.axi.data_first, env.axi.together, env.axi.b_low_clocks,
               env.axi.r_low_clocks);
      $display("test %s: %0d runs read out, %0d clocks", name, runs_done, env.timebase.total_clocks);
      scoreboard.finish(name);
    endtask

    // ------------------------------------------------------------------------
    // Time
    // ------------------------------------------------------------------------
    function longint now();
      return env.timebase.k;
    endfunction

    task clocks(int count);
      repeat (count)
        @(env.stepped);
    endtask

    task until_clock(longint k);
      while (now() < k)
        @(env.stepped);
    endtask

    task drain();
      while (env.axi.busy())
        @(env.stepped);
      clocks(12);
    endtask

    // ------------------------------------------------------------------------
    // Reset
    // ------------------------------------------------------------------------
    // rst_n is asserted and released away from the edges. With first_access
    // set, a write and a read are raised for E(0), the first clock that may
    // take them.
    task reset_dut(int hold_clocks, bit first_access);
      hce_cir_axi_item write_item;
      hce_cir_axi_item read_item;
      @(posedge env.vif.clk);
      #($urandom_range(2000, 200) * 1ps);
      env.vif.rst_n = 1'b0;
      env.axi.accepting = 0;
      env.axi.reset();
      env.trigger.reset();
      env.vif.trigger = 1'b0;
      repeat (hold_clocks)
        @(posedge env.vif.clk);
      #($urandom_range(2000, 200) * 1ps);
      env.vif.rst_n = 1'b1;
      env.axi.reset();
      env.axi.accepting = 1;
      if (first_access) begin
        write_item = env.axi.push_write(HCE_CIR_IRQ_EN, 32'($urandom_range(31)), 4'hF, 0);
        read_item = env.axi.push_read(($urandom_range(1) == 1) ? HCE_CIR_IRQ_EN : HCE_CIR_COUNT_LO, 0);
        write_item.immediate = 1;
        read_item.immediate = 1;
      end
      while (env.timebase.k < 0 || env.timebase.in_reset)
        @(env.stepped);
      if (first_access) begin
        wait_item(write_item);
        wait_item(read_item);
        scoreboard.check(!write_item.abandoned && write_item.accept_k >= 0,
                         $sformatf("first-clock write accepted at clock %0d", write_item.accept_k));
        scoreboard.check(!read_item.abandoned && read_item.accept_k >= 0,
                         $sformatf("first-clock read accepted at clock %0d", read_item.accept_k));
        $display("reset %0d: first write accepted at clock %0d, first read (0x%04h) at clock %0d",
                 env.timebase.resets, write_item.accept_k, read_item.addr, read_item.accept_k);
      end
    endtask

    // ------------------------------------------------------------------------
    // Host requests
    // ------------------------------------------------------------------------
    function hce_cir_axi_item write(bit [14:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                                    longint not_before = -1);
      return env.axi.push_write(addr, data, strb, not_before);
    endfunction

    function hce_cir_axi_item read(bit [14:0] addr, longint not_before = -1);
      return env.axi.push_read(addr, not_before);
    endfunction

    task wait_item(hce_cir_axi_item item);
      while (!item.done)
        @(env.stepped);
    endtask

    task wait_accepted(hce_cir_axi_item item);
      while (!item.accepted && !item.done)
        @(env.stepped);
    endtask

    task write_wait(bit [14:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      hce_cir_axi_item item;
      item = write(addr, data, strb);
      wait_item(item);
    endtask

    task read_wait(bit [14:0] addr, output bit [31:0] data);
      hce_cir_axi_item item;
      item = read(addr);
      wait_item(item);
      data = item.rdata;
    endtask

    task wait_writes();
      while (env.axi.writes_busy())
        @(env.stepped);
    endtask

    // ------------------------------------------------------------------------
    // Configuration and runs
    // ------------------------------------------------------------------------
    // The registers are written in a random order
    function void configure(hce_cir_config value, bit with_time = 0);
      bit [14:0] addrs[$];
      value.registers(addrs);
      if (with_time) begin
        addrs.push_back(HCE_CIR_START_LO);
        addrs.push_back(HCE_CIR_START_HI);
      end
      addrs.shuffle();
      foreach (addrs[index])
        void'(write(addrs[index], value.word(addrs[index])));
    endfunction

    function void write_start_time(longint value);
      void'(write(HCE_CIR_START_LO, value[31:0]));
      void'(write(HCE_CIR_START_HI, value[63:32]));
    endfunction

    function hce_cir_axi_item start(int mode, longint not_before = -1);
      return write(HCE_CIR_CTRL, 32'(mode), 4'hF, not_before);
    endfunction

    function hce_cir_axi_item abort(longint not_before = -1);
      return write(HCE_CIR_CTRL, HCE_CIR_ABORT | 32'($urandom_range(3)), 4'hF, not_before);
    endfunction

    function hce_cir_run_t model_run();
      hce_cir_run_t run;
      run.valid = hce_cir_model_run(run.t0, run.m_last, run.d) != 0;
      return run;
    endfunction

    // Start accepted with OKAY by the model
    task start_wait(int mode, output hce_cir_run_t run, output bit okay);
      hce_cir_axi_item item;
      item = start(mode);
      wait_accepted(item);
      okay = item.expected_resp == HCE_CIR_OKAY;
      run = model_run();
      wait_item(item);
    endtask

    // Waits for the DONE of the last accepted start, as the model places it,
    // then checks that STATE shows DONE
    task wait_done(string what = "");
      hce_cir_run_t    run;
      hce_cir_axi_item item;
      forever begin
        run = model_run();
        if (!run.valid) begin
          scoreboard.check(0, $sformatf("%s: no run to wait for at clock %0d", what, now()));
          return;
        end
        if (run.d >= 0 && now() > run.d)
          break;
        @(env.stepped);
      end
      item = read(HCE_CIR_STATE);
      wait_item(item);
      scoreboard.check(item.rdata[2:0] == HCE_CIR_DONE && item.rdata[8],
                       $sformatf("%s: STATE 0x%03h after DONE of clock %0d", what, item.rdata,
                                 run.d));
    endtask

    // Every result register, then the whole CIR window. The reads are queued
    // together, so they run back to back where the ready lines allow.
    task read_out(int period);
      hce_cir_axi_item results[$];
      hce_cir_axi_item taps[$];
      hce_cir_axi_item last;
      hce_cir_config   taken;
      wait_writes();
      taken = env.axi.shadow.taken;
      results.push_back(read(HCE_CIR_STATE));
      results.push_back(read(HCE_CIR_STATUS));
      for (bit [14:0] addr = HCE_CIR_RESULT; addr <= HCE_CIR_TS_HI; addr += 4)
        results.push_back(read(addr));
      for (int tau = 0; tau < HCE_CIR_TAPS; tau++) begin
        taps.push_back(read(15'(HCE_CIR_WINDOW + 8 * tau)));
        taps.push_back(read(15'(HCE_CIR_WINDOW + 8 * tau + 4)));
      end
      last = read(HCE_CIR_STATE);
      foreach (taps[index])
        wait_item(taps[index]);
      foreach (results[index])
        wait_item(results[index]);
      wait_item(last);
      check_results(results, taps, period);
      if (taken != null && taken == env.axi.shadow.taken && results[0].rdata[8] && last.rdata[8]
          && !last.abandoned)
        check_arithmetic(results, taps, taken);
    endtask

    // ------------------------------------------------------------------------
    // Results from the CIR read back
    // ------------------------------------------------------------------------
    // Scale, power, peak, noise, threshold, edge, fraction and timestamp are
    // worked out from the CIR words seen and the parameters of the start, as
    // the specification defines them, apart from the reference model.
    function bit [31:0] result_word(hce_cir_axi_item results[$], bit [14:0] addr);
      return results[2 + (addr - HCE_CIR_RESULT) / 4].rdata;
    endfunction

    function longint result_pair(hce_cir_axi_item results[$], bit [14:0] addr);
      return {result_word(results, addr + 4), result_word(results, addr)};
    endfunction

    function void expect_word(hce_cir_axi_item results[$], bit [14:0] addr, longint value,
                              string what);
      scoreboard.check(result_word(results, addr) == value[31:0],
                       $sformatf("%s at 0x%04h: worked out 0x%08h, read 0x%08h", what, addr,
                                 value[31:0], result_word(results, addr)));
    endfunction

    function void expect_pair(hce_cir_axi_item results[$], bit [14:0] addr, longint value,
                              string what);
      scoreboard.check(result_pair(results, addr) == value,
                       $sformatf("%s at 0x%04h: worked out %0d, read %0d", what, addr, value,
                                 result_pair(results, addr)));
    endfunction

    // t0 of the start mode, with the leads of the LEADS register
    function void check_t0(hce_cir_config run, longint t0);
      longint expected;
      expected = -1;
      case (run.start_mode)
        HCE_CIR_START_NOW:     expected = 4 * (run.start_k + HCE_CIR_LEAD);
        HCE_CIR_START_AT_TIME: expected = run.start_time;
        default: begin
          foreach (env.trigger.seen[index])
            if (env.trigger.seen[index] >= run.start_k) begin
              expected = 4 * (env.trigger.seen[index] + HCE_CIR_LEAD);
              break;
            end
        end
      endcase
      scoreboard.check(t0 == expected,
                       $sformatf("t0 %0d of the start in mode %0d at clock %0d, worked out %0d", t0,
                                 run.start_mode, run.start_k, expected));
    endfunction

    // Accumulation and correlation over the samples the ADC driver gave
    function void check_cir(hce_cir_config run, longint t0, hce_cir_axi_item taps[$]);
      int     period;
      int     step;
      longint last;
      int     sum_i[];
      int     sum_q[];
      int     h_i;
      int     h_q;
      int     wrong;
      period = run.period();
      step = 4 * run.spacing;
      last = t0 + longint'(run.symbols) * period - 1;
      if (t0 < 0 || last >= env.adc.samples_i.size()) begin
        scoreboard.check(0, $sformatf("samples %0d to %0d of the run were not all driven", t0, last));
        return;
      end
      sum_i = new[period];
      sum_q = new[period];
      for (int n = 0; n < period; n++) begin
        sum_i[n] = 0;
        sum_q[n] = 0;
        for (int symbol = 0; symbol < run.symbols; symbol++) begin
          sum_i[n] += env.adc.samples_i[t0 + symbol * period + n];
          sum_q[n] += env.adc.samples_q[t0 + symbol * period + n];
        end
      end
      wrong = 0;
      for (int tau = 0; tau < period; tau++) begin
        h_i = 0;
        h_q = 0;
        for (int i = 0; i < run.code_len; i++) begin
          h_i += run.code[i] * sum_i[(tau + i * step) % period];
          h_q += run.code[i] * sum_q[(tau + i * step) % period];
        end
        if (taps[2 * tau].rdata != h_i || taps[2 * tau + 1].rdata != h_q) begin
          wrong++;
          if (wrong <= 3)
            $error("CIR tau %0d: worked out (%0d, %0d), read (%0d, %0d)", tau, h_i, h_q,
                   int'(taps[2 * tau].rdata), int'(taps[2 * tau + 1].rdata));
        end
      end
      scoreboard.check(wrong == 0, $sformatf("CIR worked out from the samples, %0d taps differ", wrong));
    endfunction

    function void check_arithmetic(hce_cir_axi_item results[$], hce_cir_axi_item taps[$],
                                   hce_cir_config run);
      int        period;
      int        shift;
      int        length;
      bit [31:0] magnitudes;
      int        h_i;
      int        h_q;
      longint    power[];
      longint    peak;
      int        peak_index;
      longint    noise;
      longint    threshold;
      bit        not_found;
      bit        at_start;
      int        edge_index;
      int        tau;
      longint    power_before;
      longint    fraction;
      longint    position;
      longint    t0;

      period = run.period();
      power = new[period];
      magnitudes = '0;
      for (tau = 0; tau < period; tau++) begin
        // Each magnitude is formed on its own, because an unsigned operand
        // in the same expression would turn the arithmetic shift logical
        h_i = taps[2 * tau].rdata;
        h_q = taps[2 * tau + 1].rdata;
        h_i = h_i ^ (h_i >>> 31);
        h_q = h_q ^ (h_q >>> 31);
        magnitudes = magnitudes | h_i | h_q;
      end
      length = 0;
      for (int bit_index = 0; bit_index < 32; bit_index++)
        if (magnitudes[bit_index])
          length = bit_index + 1;
      shift = (length > 17) ? length - 17 : 0;

      peak = 0;
      peak_index = 0;
      for (tau = 0; tau < period; tau++) begin
        h_i = int'(taps[2 * tau].rdata) >>> shift;
        h_q = int'(taps[2 * tau + 1].rdata) >>> shift;
        power[tau] = longint'(h_i) * h_i + longint'(h_q) * h_q;
        if (power[tau] > peak) begin
          peak = power[tau];
          peak_index = tau;
        end
      end
      noise = 0;
      for (int u = 0; u < (1 << run.noise_log); u++)
        noise += power[(run.noise_start + u) % period];
      noise = noise >> run.noise_log;
      threshold = (longint'(run.noise_factor) * noise) >> 8;
      if (((longint'(run.peak_factor) * peak) >> 8) > threshold)
        threshold = (longint'(run.peak_factor) * peak) >> 8;
      not_found = peak == 0 || threshold > peak;

      edge_index = 0;
      power_before = 0;
      fraction = 0;
      at_start = 0;
      position = 0;
      if (!not_found) begin
        for (int u = 0; u <= int'(run.search); u++) begin
          tau = (peak_index - int'(run.search) + u + period) % period;
          if (power[tau] >= threshold) begin
            edge_index = tau;
            break;
          end
        end
        power_before = power[(edge_index - 1 + period) % period];
        if (power_before < threshold) begin
          fraction = ((power[edge_index] - threshold) << 16) / (power[edge_index] - power_before);
        end else begin
          at_start = 1;
          scoreboard.check(edge_index == (peak_index - int'(run.search) + period) % period,
                           "EDGE_AT_START only on the first tap of the window");
        end
        position = ((longint'(edge_index) << 16) - fraction + (longint'(period) << 16))
                   % (longint'(period) << 16);
      end

      t0 = result_pair(results, 15'h0088);
      check_t0(run, t0);
      check_cir(run, t0, taps);
      expect_word(results, HCE_CIR_RESULT, {29'd0, at_start, not_found, 1'b1}, "RESULT");
      expect_word(results, HCE_CIR_SCALE, shift, "SCALE");
      expect_word(results, HCE_CIR_PEAK_INDEX, peak_index, "PEAK_INDEX");
      expect_pair(results, 15'h0094, peak, "p_pk");
      expect_pair(results, 15'h009C, noise, "q");
      expect_pair(results, 15'h00A4, threshold, "T");
      expect_word(results, HCE_CIR_EDGE_INDEX, edge_index, "EDGE_INDEX");
      expect_pair(results, 15'h00B0, not_found ? 0 : power[edge_index], "p(tau_e)");
      expect_pair(results, 15'h00B8, power_before, "p_b");
      expect_word(results, HCE_CIR_EDGE_FRAC, fraction, "EDGE_FRAC");
      expect_word(results, 15'h00C4, not_found ? 0 : position[15:0], "TS_FRAC");
      expect_pair(results, 15'h00C8, not_found ? 0 : t0 + (position >> 16), "TS integer");
      scoreboard.arithmetic_checks++;
    endfunction

    // Rules that hold whatever the data, checked on the values seen
    function void check_results(hce_cir_axi_item results[$], hce_cir_axi_item taps[$], int period);
      bit [31:0] result;
      bit [31:0] value;
      int        nonzero_beyond;
      int        unanswered;
      if (results[0].abandoned)
        return;
      runs_done++;
      scoreboard.result_sets++;
      result = results[2].rdata;
      last_result = result;
      last_scale = results[3].rdata;
      last_peak = results[2 + (HCE_CIR_PEAK_INDEX - HCE_CIR_RESULT) / 4].rdata;
      last_edge = results[2 + (HCE_CIR_EDGE_INDEX - HCE_CIR_RESULT) / 4].rdata;
      scoreboard.check(result[0] == results[0].rdata[8],
                       $sformatf("RESULT bit 0 %0d equals STATE bit 8 %0d", result[0],
                                 results[0].rdata[8]));
      if (result[1]) begin
        not_found_seen++;
        scoreboard.check(!result[2], "EDGE_AT_START clear with NOT_FOUND");
        for (int index = (HCE_CIR_EDGE_INDEX - HCE_CIR_RESULT) / 4;
             index <= (HCE_CIR_TS_HI - HCE_CIR_RESULT) / 4; index++)
          scoreboard.check(results[2 + index].rdata == 0,
                           $sformatf("result 0x%04h reads zero with NOT_FOUND, seen 0x%08h",
                                     results[2 + index].addr, results[2 + index].rdata));
      end
      if (result[2])
        edge_at_start_seen++;
      nonzero_beyond = 0;
      unanswered = 0;
      foreach (taps[index]) begin
        if (taps[index].abandoned) begin
          unanswered++;
          continue;
        end
        scoreboard.window_reads++;
        value = taps[index].rdata;
        if (index / 2 >= period && result[0] && value != 0)
          nonzero_beyond++;
      end
      scoreboard.check(nonzero_beyond == 0,
                       $sformatf("CIR window beyond P = %0d reads zero, %0d words were not",
                                 period, nonzero_beyond));
      $display("read out at clock %0d: RESULT 0x%01h SCALE %0d PEAK_INDEX %0d EDGE_INDEX %0d EDGE_FRAC 0x%04h, %0d window reads abandoned",
               now(), result[2:0], results[3].rdata, last_peak, last_edge,
               results[2 + (HCE_CIR_EDGE_FRAC - HCE_CIR_RESULT) / 4].rdata, unanswered);
    endfunction

    // One whole run: configuration, start, DONE and read-out. Returns 0
    // when the model refused the start.
    task run_once(hce_cir_config value, int mode, string what, output hce_cir_run_t run);
      bit okay;
      cfg = value;
      configure(value, 0);
      if (mode == HCE_CIR_START_AT_TIME) begin
        wait_writes();
        value.start_time = 4 * (now() + 40 + $urandom_range(40));
        write_start_time(value.start_time);
      end
      env.adc.channel.build(value);
      $display("%s at clock %0d: %s, mode %0d, %s", what, now(), value.describe(), mode,
               env.adc.channel.describe());
      start_wait(mode, run, okay);
      if (!okay) begin
        $display("%s: start refused by the model", what);
        run.valid = 0;
        return;
      end
      if (mode == HCE_CIR_START_TRIGGER)
        pulse_trigger(now() + $urandom_range(30, 2), $urandom_range(6, 1));
      wait_done(what);
      run = model_run();
      $display("%s: t0 %0d m_last %0d DONE at clock %0d", what, run.t0, run.m_last, run.d);
      read_out(value.period());
    endtask

    // ------------------------------------------------------------------------
    // Trigger
    // ------------------------------------------------------------------------
    // The level rises away from the edges, after E(t - 1), so the first
    // synchronizer flop sees it at E(t)
    task pulse_trigger(longint t, int high_clocks);
      until_clock(t - 1);
      #($urandom_range(1800, 300) * 1ps);
      env.vif.trigger = 1'b1;
      fork
        begin
          repeat (high_clocks)
            @(env.stepped);
          #($urandom_range(1800, 300) * 1ps);
          env.vif.trigger = 1'b0;
        end
      join_none
    endtask

    // ------------------------------------------------------------------------
    // Flags
    // ------------------------------------------------------------------------
    task clear_status();
      write_wait(HCE_CIR_STATUS, 32'h1F);
    endtask
  endclass

endpackage
