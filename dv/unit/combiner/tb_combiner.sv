// ============================================================================
// tb_combiner.sv  Unit testbench of the combiner
// ============================================================================

module tb_combiner;

  `include "hce_params.vh"

  localparam int Elements = HCE_TAPS * HCE_LANES;
  localparam int YBusWidth = Elements * 2 * HCE_INTERP_WIDTH;
  localparam int CoefBusWidth = Elements * 2 * HCE_COEF_WIDTH;
  localparam int NoiseBusWidth = HCE_LANES * HCE_NOISE_WIDTH;

  // Where each input of output clock m is registered, relative to E(m)
  localparam int YEdge = HCE_LATENCY - HCE_LAT_COMB;
  localparam int NoiseEdge = HCE_LATENCY - 5;
  localparam int SettingVisible = 2;
  localparam int ClearVisible = 2;

  localparam int WatchdogCycles = 200_000;
  localparam logic [31:0] CountMax = 32'hFFFF_FFFF;

  // ---------------------------------------------------------------------------
  // Stimulus modes
  // ---------------------------------------------------------------------------
  typedef enum {
    DataRandom,
    DataTypical,
    DataExtreme,
    DataInPhase,
    DataZero
  } data_mode_e;

  typedef enum {
    NoiseZero,
    NoiseRandom,
    NoiseExtreme
  } noise_mode_e;

  typedef struct {
    int          accepted;
    bit          is_format;
    logic [15:0] value;
  } setting_write_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                           clk;
  logic                           rst_n;
  logic [          YBusWidth-1:0] fb_y;
  logic [       CoefBusWidth-1:0] tc_coef;
  logic [      NoiseBusWidth-1:0] noise_i;
  logic [      NoiseBusWidth-1:0] noise_q;
  logic [      HCE_ATT_WIDTH-1:0] regs_att;
  logic                           regs_format;
  logic                           regs_sat_clear;
  logic [  HCE_DAC_BUS_WIDTH-1:0] dac_i;
  logic [  HCE_DAC_BUS_WIDTH-1:0] dac_q;
  logic                           comb_sat_ev;
  logic [HCE_SAT_COUNT_WIDTH-1:0] comb_sat_i;
  logic [HCE_SAT_COUNT_WIDTH-1:0] comb_sat_q;

  hce_combiner dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fb_y          (fb_y),
      .tc_coef       (tc_coef),
      .noise_i       (noise_i),
      .noise_q       (noise_q),
      .regs_att      (regs_att),
      .regs_format   (regs_format),
      .regs_sat_clear(regs_sat_clear),
      .dac_i         (dac_i),
      .dac_q         (dac_q),
      .comb_sat_ev   (comb_sat_ev),
      .comb_sat_i    (comb_sat_i),
      .comb_sat_q    (comb_sat_q)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  data_mode_e                             data_mode = DataRandom;
  noise_mode_e                            noise_mode = NoiseZero;
  int                                     att_write_rate = 0;
  int                                     format_write_rate = 0;
  int                                     clear_rate = 0;
  logic           [                 15:0] att_choice = HCE_ATT_UNITY;
  bit                                     att_fixed = 1'b0;

  int                                     edge_index = -1;
  int                                     cycles = 0;

  logic           [        YBusWidth-1:0] y_hist                     [int];
  logic           [     CoefBusWidth-1:0] coef_hist                  [int];
  logic           [HCE_DAC_BUS_WIDTH-1:0] exp_i                      [int];
  logic           [HCE_DAC_BUS_WIDTH-1:0] exp_q                      [int];
  logic           [        HCE_LANES-1:0] exp_sat_i                  [int];
  logic           [        HCE_LANES-1:0] exp_sat_q                  [int];

  setting_write_t                         drive_queue                [$];
  setting_write_t                         model_queue                [$];
  int                                     clear_queue                [$];

  logic           [                 15:0] model_att;
  logic                                   model_format;
  logic           [                 15:0] last_word_att;
  logic                                   last_word_format;
  logic           [                 31:0] model_count_i;
  logic           [                 31:0] model_count_q;
  logic           [                 31:0] model_port_i;
  logic           [                 31:0] model_port_q;

  int                                     words_checked = 0;
  int                                     att_switches = 0;
  int                                     format_switches = 0;
  int                                     sat_pos = 0;
  int                                     sat_neg = 0;
  int                                     pinned_clocks = 0;
  int                                     clears_seen = 0;
  int                                     inphase_unclipped = 0;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  function automatic longint sext18(logic [17:0] value);
    return longint'(signed'(value));
  endfunction

  function automatic longint sext24(logic [23:0] value);
    return longint'(signed'(value));
  endfunction

  // One component of one lane, returning the DAC code and the saturation flag
  function automatic void model_lane(
      input longint sum, input logic [15:0] att, input logic [23:0] noise, input logic format,
      output logic [15:0] code, output logic saturated, output bit negative);
    longint v;
    longint z;
    v = (sum * longint'(att) + sext24(noise) * (64'sd1 <<< 21) + (64'sd1 <<< 28)) >>> 29;
    saturated = (v > 32767) || (v < -32768);
    negative = v < 0;
    z = (v > 32767) ? 32767 : (v < -32768) ? -32768 : v;
    if (format) z = z + 32768;
    code = z[15:0];
  endfunction

  task automatic model_word(input int m, input logic [NoiseBusWidth-1:0] n_i,
                            input logic [NoiseBusWidth-1:0] n_q, input logic [15:0] att,
                            input logic format);
    logic [YBusWidth-1:0] y;
    logic [CoefBusWidth-1:0] c;
    logic [HCE_DAC_BUS_WIDTH-1:0] word_i, word_q;
    logic [HCE_LANES-1:0] flags_i, flags_q;
    int x;
    bit unclipped;

    y = y_hist[m];
    c = coef_hist[m];
    x = m + HCE_LATENCY;
    unclipped = 1'b1;
    for (int k = 0; k < HCE_LANES; k++) begin
      longint sum_i, sum_q;
      logic [15:0] code;
      logic sat;
      bit negative;
      sum_i = 0;
      sum_q = 0;
      for (int t = 0; t < HCE_TAPS; t++) begin
        int e;
        longint ci, cq, yi, yq;
        e  = (t * HCE_LANES + k) * 36;
        ci = sext18(c[e+:18]);
        cq = sext18(c[e+18+:18]);
        yi = sext18(y[e+:18]);
        yq = sext18(y[e+18+:18]);
        sum_i += ci * yi - cq * yq;
        sum_q += ci * yq + cq * yi;
      end
      model_lane(sum_i, att, n_i[k*24+:24], format, code, sat, negative);
      word_i[k*16+:16] = code;
      flags_i[k] = sat;
      if (sat) begin
        if (negative) sat_neg++;
        else sat_pos++;
      end
      unclipped &= !sat;
      model_lane(sum_q, att, n_q[k*24+:24], format, code, sat, negative);
      word_q[k*16+:16] = code;
      flags_q[k] = sat;
      if (sat) begin
        if (negative) sat_neg++;
        else sat_pos++;
      end
      unclipped &= !sat;
    end
    if (data_mode == DataInPhase && unclipped) inphase_unclipped++;
    exp_i[x] = word_i;
    exp_q[x] = word_q;
    exp_sat_i[x] = flags_i;
    exp_sat_q[x] = flags_q;
    y_hist.delete(m);
    coef_hist.delete(m);
  endtask

  function automatic logic [31:0] count_after(logic [31:0] count, logic [HCE_LANES-1:0] flags);
    logic [32:0] sum;
    sum = {1'b0, count} + $countones(flags);
    return sum[32] ? CountMax : sum[31:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus values
  // ---------------------------------------------------------------------------
  function automatic logic [17:0] pick18(data_mode_e mode, int full_log2);
    case (mode)
      DataRandom: return 18'($urandom);
      DataTypical: begin
        int range;
        range = 1 << full_log2;
        return 18'(int'($urandom_range(0, 2 * range - 1)) - range);
      end
      DataExtreme: begin
        case ($urandom_range(
            0, 5
        ))
          0, 1: return 18'h2_0000;
          2, 3: return 18'h1_FFFF;
          4: return 18'h0_0000;
          default: return 18'($urandom);
        endcase
      end
      default: return 18'h0;
    endcase
  endfunction

  task automatic make_inputs(output logic [YBusWidth-1:0] y, output logic [CoefBusWidth-1:0] c);
    logic [17:0] ci, cq, yi, yq;
    if (data_mode == DataInPhase) begin
      // Every tap and lane at the same corner, all taps adding in phase
      ci = $urandom_range(0, 1) ? 18'h2_0000 : 18'h1_FFFF;
      cq = $urandom_range(0, 1) ? 18'h2_0000 : 18'h1_FFFF;
      yi = $urandom_range(0, 1) ? 18'h2_0000 : 18'h1_FFFF;
      yq = $urandom_range(0, 1) ? 18'h2_0000 : 18'h1_FFFF;
      for (int e = 0; e < Elements; e++) begin
        c[e*36+:36] = {cq, ci};
        y[e*36+:36] = {yq, yi};
      end
    end else begin
      for (int e = 0; e < Elements; e++) begin
        c[e*36+:36] = {pick18(data_mode, 13), pick18(data_mode, 13)};
        y[e*36+:36] = {pick18(data_mode, 15), pick18(data_mode, 15)};
      end
    end
  endtask

  function automatic logic [NoiseBusWidth-1:0] make_noise();
    logic [NoiseBusWidth-1:0] n;
    for (int k = 0; k < HCE_LANES; k++) begin
      case (noise_mode)
        NoiseRandom: n[k*24+:24] = 24'($urandom);
        NoiseExtreme: n[k*24+:24] = $urandom_range(0, 1) ? 24'h80_0000 : 24'h7F_FFFF;
        default: n[k*24+:24] = 24'h0;
      endcase
    end
    return n;
  endfunction

  function automatic logic [15:0] make_att();
    if (att_fixed) return att_choice;
    case ($urandom_range(
        0, 7
    ))
      0: return 16'h0000;
      1: return 16'h0001;
      2: return 16'hFFFF;
      3: return HCE_ATT_UNITY;
      default: return 16'($urandom);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Driver and model, one step per edge
  // ---------------------------------------------------------------------------
  task automatic reset_model();
    y_hist.delete();
    coef_hist.delete();
    exp_i.delete();
    exp_q.delete();
    exp_sat_i.delete();
    exp_sat_q.delete();
    drive_queue.delete();
    model_queue.delete();
    clear_queue.delete();
    model_att = HCE_ATT_UNITY;
    model_format = 1'b0;
    last_word_att = HCE_ATT_UNITY;
    last_word_format = 1'b0;
    model_count_i = '0;
    model_count_q = '0;
    model_port_i = '0;
    model_port_q = '0;
    edge_index = -1;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_model();
      fb_y           <= 'x;
      tc_coef        <= 'x;
      noise_i        <= 'x;
      noise_q        <= 'x;
      regs_att       <= HCE_ATT_UNITY;
      regs_format    <= 1'b0;
      regs_sat_clear <= 1'b0;
    end else begin
      int j;
      logic [YBusWidth-1:0] y;
      logic [CoefBusWidth-1:0] c;
      logic [NoiseBusWidth-1:0] n_i, n_q;
      logic [HCE_LANES-1:0] last_i, last_q;

      edge_index++;
      j = edge_index;

      // Counters load at E(j) from the word launched at E(j - 1), and the
      // ports show them one clock later
      model_port_i = model_count_i;
      model_port_q = model_count_q;
      last_i = exp_sat_i.exists(j - 1) ? exp_sat_i[j-1] : '0;
      last_q = exp_sat_q.exists(j - 1) ? exp_sat_q[j-1] : '0;
      if (regs_sat_clear) begin
        model_count_i = '0;
        model_count_q = '0;
        clears_seen++;
      end else begin
        model_count_i = count_after(model_count_i, last_i);
        model_count_q = count_after(model_count_q, last_q);
      end
      if (model_count_i == CountMax && last_i != '0) pinned_clocks++;
      exp_i.delete(j - 2);
      exp_q.delete(j - 2);
      exp_sat_i.delete(j - 2);
      exp_sat_q.delete(j - 2);

      // Register writes accepted at clock j
      if (att_write_rate != 0 && $urandom_range(1, att_write_rate) == 1) begin
        setting_write_t w;
        w = '{accepted: j, is_format: 1'b0, value: make_att()};
        drive_queue.push_back(w);
        model_queue.push_back(w);
      end
      if (format_write_rate != 0 && $urandom_range(1, format_write_rate) == 1) begin
        setting_write_t w;
        w = '{accepted: j, is_format: 1'b1, value: 16'($urandom_range(0, 1))};
        drive_queue.push_back(w);
        model_queue.push_back(w);
      end
      if (clear_rate != 0 && $urandom_range(1, clear_rate) == 1) clear_queue.push_back(j);

      // The registers show a write SettingVisible clocks after acceptance
      while (drive_queue.size() > 0 && drive_queue[0].accepted + SettingVisible == j) begin
        if (drive_queue[0].is_format) regs_format <= drive_queue[0].value[0];
        else regs_att <= drive_queue[0].value;
        void'(drive_queue.pop_front());
      end
      regs_sat_clear <= 1'b0;
      while (clear_queue.size() > 0 && clear_queue[0] + ClearVisible == j) begin
        regs_sat_clear <= 1'b1;
        void'(clear_queue.pop_front());
      end

      // Interpolated samples and coefficients of clock j - YEdge
      make_inputs(y, c);
      y_hist[j-YEdge] = y;
      coef_hist[j-YEdge] = c;
      fb_y    <= y;
      tc_coef <= c;

      // Noise of clock j - NoiseEdge, which completes that word
      n_i = make_noise();
      n_q = make_noise();
      noise_i <= n_i;
      noise_q <= n_q;
      if (j - NoiseEdge >= 0) begin
        int m;
        int x;
        m = j - NoiseEdge;
        x = m + HCE_LATENCY;
        // A write accepted at clock k applies to every word launched at
        // E(k + HCE_LAT_SETTING) and later.
        while (model_queue.size() > 0 && model_queue[0].accepted + HCE_LAT_SETTING <= x) begin
          if (model_queue[0].is_format) model_format = model_queue[0].value[0];
          else model_att = model_queue[0].value;
          void'(model_queue.pop_front());
        end
        if (model_att != last_word_att) att_switches++;
        if (model_format != last_word_format) format_switches++;
        last_word_att = model_att;
        last_word_format = model_format;
        model_word(m, n_i, n_q, model_att, model_format);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output check, half a clock after each edge
  // ---------------------------------------------------------------------------
  bit force_request = 1'b0;

  always @(negedge clk) begin
    if (rst_n && edge_index >= 0) begin
      int x;
      logic [HCE_DAC_BUS_WIDTH-1:0] want_i, want_q;
      logic want_ev;
      x = edge_index;
      if (x < HCE_LATENCY) begin
        want_i  = '0;
        want_q  = '0;
        want_ev = 1'b0;
      end else begin
        if (!exp_i.exists(x)) $fatal(1, "no expected word for E(%0d)", x);
        want_i  = exp_i[x];
        want_q  = exp_q[x];
        want_ev = |{exp_sat_i[x], exp_sat_q[x]};
        words_checked++;
      end
      if (dac_i !== want_i || dac_q !== want_q) begin
        $fatal(1, "E(%0d): DAC word I %h Q %h, expected I %h Q %h", x, dac_i, dac_q, want_i,
               want_q);
      end
      if (comb_sat_ev !== want_ev) begin
        $fatal(1, "E(%0d): comb_sat_ev %b, expected %b", x, comb_sat_ev, want_ev);
      end
      if (comb_sat_i !== model_port_i || comb_sat_q !== model_port_q) begin
        $fatal(1, "E(%0d): counters I %h Q %h, expected I %h Q %h", x, comb_sat_i, comb_sat_q,
               model_port_i, model_port_q);
      end

      // Preload both counters just below the top. The checker's step
      // assertions would see the jump, so they are held off for one clock.
      if (force_request) begin
        $assertoff(0, dut.u_checker);
        force dut.u_sat_count_i.count = 32'hFFFF_FFF0;
        force dut.u_sat_count_q.count = 32'hFFFF_FFF8;
        release dut.u_sat_count_i.count;
        release dut.u_sat_count_q.count;
        model_count_i = 32'hFFFF_FFF0;
        model_count_q = 32'hFFFF_FFF8;
        force_request = 1'b0;
        @(negedge clk);
        $asserton(0, dut.u_checker);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic run(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(int low_cycles);
    // Assert between edges, release just after a falling edge
    #2;
    rst_n = 1'b0;
    #1;
    if (dac_i !== '0 || dac_q !== '0 || comb_sat_ev !== 1'b0 || comb_sat_i !== '0 ||
        comb_sat_q !== '0) begin
      $fatal(1, "outputs not cleared by reset");
    end
    repeat (low_cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic expect_counters_pinned();
    if (comb_sat_i !== CountMax || comb_sat_q !== CountMax) begin
      $fatal(1, "counters not pinned: I %h Q %h", comb_sat_i, comb_sat_q);
    end
  endtask

  int seed_arg;

  initial begin
    if ($value$plusargs("seed=%d", seed_arg)) void'($urandom(seed_arg));
    // A real falling edge, so the reset also acts under a random start state
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Typical levels, settings changing, random noise
    data_mode = DataTypical;
    noise_mode = NoiseRandom;
    att_write_rate = 23;
    format_write_rate = 37;
    clear_rate = 200;
    run(3000);

    // Full random operands, saturation of both signs
    data_mode = DataRandom;
    att_write_rate = 11;
    run(2000);

    // Extreme operands and noise
    data_mode  = DataExtreme;
    noise_mode = NoiseExtreme;
    run(2000);

    // Twelve taps in phase at full scale with a small attenuation must
    // not saturate, so the exact sum is seen at the outputs.
    att_write_rate = 0;
    format_write_rate = 0;
    clear_rate = 0;
    noise_mode = NoiseRandom;
    att_fixed = 1'b1;
    att_choice = 16'h0001;
    att_write_rate = 1;
    run(4);
    att_write_rate = 0;
    data_mode = DataInPhase;
    run(500);
    if (inphase_unclipped == 0) $fatal(1, "no unclipped in-phase word was checked");

    // The same at the largest attenuation saturates both ways
    att_choice = 16'hFFFF;
    att_write_rate = 1;
    run(4);
    att_write_rate = 0;
    run(500);

    // Counters near the top, then held there
    data_mode = DataExtreme;
    run(HCE_LATENCY);
    force_request = 1'b1;
    run(200);
    expect_counters_pinned();
    if (pinned_clocks == 0) $fatal(1, "counter never held at the top");

    // A clear restarts them from zero
    clear_rate = 1;
    run(3);
    clear_rate = 0;
    run(HCE_LATENCY);

    // Random settings at a high rate, back to back writes included
    att_fixed = 1'b0;
    data_mode = DataTypical;
    noise_mode = NoiseRandom;
    att_write_rate = 3;
    format_write_rate = 4;
    clear_rate = 50;
    run(3000);

    // Reset in the middle of traffic
    data_mode = DataRandom;
    run(37);
    apply_reset(3);
    run(2000);

    // Long run of all modes
    for (int round = 0; round < 8; round++) begin
      data_mode = data_mode_e'($urandom_range(0, 4));
      noise_mode = noise_mode_e'($urandom_range(0, 2));
      att_write_rate = $urandom_range(0, 40);
      format_write_rate = $urandom_range(0, 60);
      clear_rate = $urandom_range(0, 300);
      run(1500);
    end
    att_write_rate = 0;
    format_write_rate = 0;
    clear_rate = 0;
    run(HCE_LATENCY + 4);

    if (att_switches < 50 || format_switches < 50) begin
      $fatal(1, "too few setting changes: ATTEN %0d, OUT_CTRL %0d", att_switches, format_switches);
    end
    if (sat_pos == 0 || sat_neg == 0) $fatal(1, "saturation of both signs not reached");
    if (clears_seen == 0) $fatal(1, "no counter clear");
    $display("TEST PASSED: %0d words, %0d ATTEN and %0d OUT_CTRL changes, %0d/%0d saturations",
             words_checked, att_switches, format_switches, sat_pos, sat_neg);
    $finish;
  end

endmodule
