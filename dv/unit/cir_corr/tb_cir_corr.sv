// ============================================================================
// tb_cir_corr.sv  Unit testbench of the correlator and accumulation
// ============================================================================

`timescale 1ns / 1ps

module tb_cir_corr;

  `include "hce_cir_params.vh"

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int AdcBus = HCE_CIR_LANES * HCE_CIR_ADC_WIDTH;
  localparam int AccLane = 2 * HCE_CIR_ACC_WIDTH;
  localparam int HLane = 2 * HCE_CIR_H_WIDTH;
  localparam int AccMax = (1 << (HCE_CIR_ACC_WIDTH - 1)) - 1;
  localparam int AccMin = -(1 << (HCE_CIR_ACC_WIDTH - 1));
  localparam int AdcMax = (1 << (HCE_CIR_ADC_WIDTH - 1)) - 1;
  localparam int AdcMin = -(1 << (HCE_CIR_ADC_WIDTH - 1));
  localparam int RandomRuns = 40;
  localparam int ErrorLimit = 20;
  localparam longint WatchdogClocks = 2_000_000;

  // Clocks from corr_start to the detector's first read, less S(2K - 1) - K
  localparam int DetectFrom = HCE_CIR_CORR_FIXED;

  // Accumulated symbol contents
  typedef enum {
    DataRandom,
    DataSmall,
    DataFullPos,
    DataFullNeg,
    DataMatched,
    DataSparse
  } data_mode_e;

  // Code contents
  typedef enum {
    CodeTernary,
    CodeSigns,
    CodeAllPos,
    CodeAllNeg
  } code_mode_e;

  // ADC bus contents in accumulation runs
  typedef enum {
    AdcRandom,
    AdcFullPos,
    AdcFullNeg,
    AdcMixed
  } adc_mode_e;

  // ==========================================================================
  // Clock, reset and the units
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.111 clk = ~clk;

  logic [                AdcBus-1:0] adc_i = '0;
  logic [                AdcBus-1:0] adc_q = '0;
  logic                              acc_valid = 1'b0;
  logic                              acc_first = 1'b0;
  logic [     HCE_CIR_WORD_BITS-1:0] acc_word = '0;
  logic                              flush = 1'b0;
  logic                              corr_start = 1'b0;
  logic [       HCE_CIR_K_WIDTH-1:0] run_k = 7'd1;
  logic [       HCE_CIR_S_WIDTH-1:0] run_s = 5'd16;
  logic [    HCE_CIR_CODE_WIDTH-1:0] run_code = '0;
  logic                              corr_rd_en;
  logic [     HCE_CIR_WORD_BITS-1:0] corr_rd_addr;
  logic [HCE_CIR_ACC_WORD_WIDTH-1:0] accum_rd_data;
  logic [HCE_CIR_ACC_WORD_WIDTH-1:0] direct_rd_data;
  logic [HCE_CIR_ACC_WORD_WIDTH-1:0] corr_rd_data;
  logic                              cir_wr_en;
  logic [     HCE_CIR_WORD_BITS-1:0] cir_wr_addr;
  logic [  HCE_CIR_H_WORD_WIDTH-1:0] cir_wr_data;
  logic [       HCE_CIR_H_WIDTH-1:0] cir_or;
  logic                              det_rd_en = 1'b0;
  logic [     HCE_CIR_WORD_BITS-1:0] det_rd_addr = '0;
  logic                              host_rd_en = 1'b0;
  logic [     HCE_CIR_WORD_BITS-1:0] host_rd_addr = '0;
  logic [  HCE_CIR_H_WORD_WIDTH-1:0] cir_rd_data;

  // The correlator reads the accumulation unit, or in direct runs a model of
  // its memory that holds any 24-bit symbol and returns X for unread words.
  logic                              direct = 1'b1;
  assign corr_rd_data = direct ? direct_rd_data : accum_rd_data;

  hce_cir_accum u_accum (
      .clk         (clk),
      .rst_n       (rst_n),
      .adc_i       (adc_i),
      .adc_q       (adc_q),
      .acc_valid   (acc_valid),
      .acc_first   (acc_first),
      .acc_word    (acc_word),
      .flush       (flush),
      .corr_rd_en  (corr_rd_en),
      .corr_rd_addr(corr_rd_addr),
      .corr_rd_data(accum_rd_data)
  );

  hce_cir_corr u_corr (
      .clk         (clk),
      .rst_n       (rst_n),
      .corr_start  (corr_start),
      .run_k       (run_k),
      .run_s       (run_s),
      .run_code    (run_code),
      .flush       (flush),
      .corr_rd_en  (corr_rd_en),
      .corr_rd_addr(corr_rd_addr),
      .corr_rd_data(corr_rd_data),
      .cir_wr_en   (cir_wr_en),
      .cir_wr_addr (cir_wr_addr),
      .cir_wr_data (cir_wr_data),
      .cir_or      (cir_or)
  );

  hce_cir_mem u_mem (
      .clk         (clk),
      .wr_en       (cir_wr_en),
      .wr_addr     (cir_wr_addr),
      .wr_data     (cir_wr_data),
      .det_rd_en   (det_rd_en),
      .det_rd_addr (det_rd_addr),
      .host_rd_en  (host_rd_en),
      .host_rd_addr(host_rd_addr),
      .rd_data     (cir_rd_data)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  // clock_q is x during clock x, the clock after the x-th rising edge.
  longint clock_q = 0;
  int     errors = 0;

  always @(posedge clk) clock_q <= clock_q + 1;

  // Run of the correlator under check
  int                                run_kk;
  int                                run_ss;
  int                                run_p;
  int                                run_words;
  int                                code_value             [0:HCE_CIR_K_MAX-1];
  longint                            start_clock;
  longint                            detect_clock;
  bit                                writes_expected = 1'b0;
  int                                runs_checked = 0;
  int                                flush_runs = 0;
  int                                reset_runs = 0;
  int                                full_scale_runs = 0;

  // Accumulated symbol and expected CIR, by sample and tap index
  int                                a_i                    [0:HCE_CIR_P_MAX-1];
  int                                a_q                    [0:HCE_CIR_P_MAX-1];
  int                                h_i                    [0:HCE_CIR_P_MAX-1];
  int                                h_q                    [0:HCE_CIR_P_MAX-1];
  logic   [     HCE_CIR_H_WIDTH-1:0] h_or;
  longint                            h_peak;

  // Words written by the correlator in this run
  logic   [HCE_CIR_H_WORD_WIDTH-1:0] written                [0:HCE_CIR_WORDS-1];
  bit                                written_flag           [0:HCE_CIR_WORDS-1];
  int                                write_count;
  longint                            last_write_clock;

  task automatic fail(input string text);
    errors++;
    $error("clock %0d: %s", clock_q, text);
    if (errors >= ErrorLimit) begin
      $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  endtask

  // ==========================================================================
  // Memory model of direct runs
  // ==========================================================================
  logic [HCE_CIR_ACC_WORD_WIDTH-1:0] direct_words [0:HCE_CIR_WORDS-1];
  logic [HCE_CIR_ACC_WORD_WIDTH-1:0] direct_rd_s1;

  always @(posedge clk) begin
    direct_rd_s1   <= corr_rd_en ? direct_words[corr_rd_addr] : 'x;
    direct_rd_data <= direct_rd_s1;
  end

  task automatic load_direct_words();
    for (int word = 0; word < HCE_CIR_WORDS; word++) begin
      direct_words[word] = 'x;
    end
    for (int n = 0; n < run_p; n++) begin
      direct_words[n/4][(n%4)*AccLane+:HCE_CIR_ACC_WIDTH] = HCE_CIR_ACC_WIDTH'(a_i[n]);
      direct_words[n/4][(n%4)*AccLane+HCE_CIR_ACC_WIDTH+:HCE_CIR_ACC_WIDTH] =
          HCE_CIR_ACC_WIDTH'(a_q[n]);
    end
  endtask

  // ==========================================================================
  // Reference: correlation and scale OR by their definitions
  // ==========================================================================
  function automatic int magnitude(input int value);
    return value ^ (value >>> 31);
  endfunction

  task automatic model_cir();
    longint sum_i;
    longint sum_q;
    int     spacing;
    spacing = 4 * run_ss;
    h_or = '0;
    h_peak = 0;
    for (int tau = 0; tau < run_p; tau++) begin
      sum_i = 0;
      sum_q = 0;
      for (int i = 0; i < run_kk; i++) begin
        sum_i += longint'(code_value[i]) * a_i[(tau+i*spacing)%run_p];
        sum_q += longint'(code_value[i]) * a_q[(tau+i*spacing)%run_p];
      end
      if (sum_i > 64'sh7FFF_FFFF || sum_i < -64'sh8000_0000 || sum_q > 64'sh7FFF_FFFF ||
          sum_q < -64'sh8000_0000) begin
        fail($sformatf("model sum past 32 bits at tau %0d", tau));
      end
      h_i[tau] = int'(sum_i);
      h_q[tau] = int'(sum_q);
      h_or |= magnitude(h_i[tau]) | magnitude(h_q[tau]);
      if (sum_i > h_peak) h_peak = sum_i;
      if (-sum_i > h_peak) h_peak = -sum_i;
      if (sum_q > h_peak) h_peak = sum_q;
      if (-sum_q > h_peak) h_peak = -sum_q;
    end
  endtask

  function automatic logic [HCE_CIR_H_WORD_WIDTH-1:0] expected_word(input int word);
    logic [HCE_CIR_H_WORD_WIDTH-1:0] value;
    for (int lane = 0; lane < HCE_CIR_LANES; lane++) begin
      value[lane*HLane+:HCE_CIR_H_WIDTH] = h_i[4*word+lane];
      value[lane*HLane+HCE_CIR_H_WIDTH+:HCE_CIR_H_WIDTH] = h_q[4*word+lane];
    end
    return value;
  endfunction

  // ==========================================================================
  // Run settings
  // ==========================================================================
  task automatic pick_shape(input int k, input int s);
    run_kk = k;
    run_ss = s;
    run_p = 4 * k * s;
    run_words = k * s;
    if (run_p < HCE_CIR_P_MIN || run_p > HCE_CIR_P_MAX) begin
      fail($sformatf("bench picked P = %0d", run_p));
    end
  endtask

  task automatic pick_random_shape();
    int k;
    int s;
    do begin
      k = $urandom_range(1, HCE_CIR_K_MAX);
      s = $urandom_range(1, HCE_CIR_S_MAX);
    end while (4 * k * s < HCE_CIR_P_MIN || 4 * k * s > HCE_CIR_P_MAX);
    pick_shape(k, s);
  endtask

  // Unused entries from K on hold random bits, which the correlator must
  // ignore.
  logic [HCE_CIR_CODE_WIDTH-1:0] code_bits;

  task automatic apply_settings();
    run_k    <= HCE_CIR_K_WIDTH'(run_kk);
    run_s    <= HCE_CIR_S_WIDTH'(run_ss);
    run_code <= code_bits;
  endtask

  task automatic pick_code(input code_mode_e mode);
    logic [1:0] entry;
    for (int i = 0; i < HCE_CIR_K_MAX; i++) begin
      if (i >= run_kk) begin
        entry = 2'($urandom);
        code_value[i] = 0;
      end else begin
        case (mode)
          CodeTernary: code_value[i] = $urandom_range(0, 2) - 1;
          CodeSigns:   code_value[i] = ($urandom_range(0, 1) == 1) ? 1 : -1;
          CodeAllPos:  code_value[i] = 1;
          default:     code_value[i] = -1;
        endcase
        case (code_value[i])
          1:       entry = 2'b01;
          -1:      entry = 2'b11;
          default: entry = ($urandom_range(0, 1) == 1) ? 2'b10 : 2'b00;
        endcase
      end
      code_bits[2*i+:2] = entry;
    end
  endtask

  function automatic int random_acc(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  task automatic pick_symbol(input data_mode_e mode);
    int sign;
    for (int n = 0; n < run_p; n++) begin
      case (mode)
        DataRandom: begin
          a_i[n] = random_acc(AccMin, AccMax);
          a_q[n] = random_acc(AccMin, AccMax);
        end
        DataSmall: begin
          a_i[n] = random_acc(-200, 200);
          a_q[n] = random_acc(-200, 200);
        end
        DataFullPos: begin
          a_i[n] = AccMax;
          a_q[n] = AccMax;
        end
        DataFullNeg: begin
          a_i[n] = AccMin;
          a_q[n] = AccMin;
        end
        DataMatched: begin
          // Every term of h(r) adds at full scale for each residue r < D
          sign = code_value[n/(4*run_ss)] >= 0 ? 1 : -1;
          if (n % 2 == 1) sign = -sign;
          a_i[n] = sign > 0 ? AccMax : AccMin;
          a_q[n] = sign > 0 ? AccMin : AccMax;
        end
        default: begin
          a_i[n] = ($urandom_range(0, 15) == 0) ? random_acc(AccMin, AccMax) : 0;
          a_q[n] = ($urandom_range(0, 15) == 0) ? random_acc(AccMin, AccMax) : 0;
        end
      endcase
    end
  endtask

  // ==========================================================================
  // Write monitor
  // ==========================================================================
  always @(negedge clk) begin
    if (rst_n && cir_wr_en === 1'b1) begin
      if (!writes_expected) begin
        fail($sformatf("CIR write of word %0d outside a run", cir_wr_addr));
      end else if (clock_q <= start_clock || clock_q >= detect_clock) begin
        fail($sformatf(
             "CIR write of word %0d in clock c0 + %0d, window ends at c0 + %0d",
             cir_wr_addr,
             clock_q - start_clock,
             detect_clock - start_clock
             ));
      end else if (int'(cir_wr_addr) >= run_words) begin
        fail($sformatf("CIR write of word %0d, symbol has %0d", cir_wr_addr, run_words));
      end else if (written_flag[cir_wr_addr]) begin
        fail($sformatf("CIR word %0d written twice", cir_wr_addr));
      end else begin
        written[cir_wr_addr] = cir_wr_data;
        written_flag[cir_wr_addr] = 1'b1;
        write_count++;
        last_write_clock = clock_q;
      end
    end else if (rst_n && cir_wr_en !== 1'b0) begin
      fail("CIR write enable unknown");
    end
  end

  // ==========================================================================
  // Correlator run
  // ==========================================================================
  task automatic wait_clocks(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Every task returns at a rising edge, where clock_q still reads the clock
  // before it. This one returns at the edge that begins clock x.
  task automatic at_clock(input longint x);
    while (clock_q + 1 < x) @(posedge clk);
    if (clock_q + 1 != x) fail($sformatf("bench missed clock %0d", x));
  endtask

  // Pulse corr_start in the clock that begins at the next edge
  task automatic start_correlation();
    for (int word = 0; word < HCE_CIR_WORDS; word++) written_flag[word] = 1'b0;
    write_count = 0;
    last_write_clock = -1;
    @(posedge clk);
    corr_start <= 1'b1;
    start_clock = clock_q + 1;
    detect_clock = start_clock + run_ss * (2 * run_kk - 1) - run_kk + DetectFrom;
    writes_expected = 1'b1;
    @(posedge clk);
    corr_start <= 1'b0;
  endtask

  // The scale OR must hold from the clock of a flush to the next corr_start.
  logic [HCE_CIR_H_WIDTH-1:0] held_or;
  bit                         or_watch = 1'b0;
  bit                         or_held = 1'b0;

  always @(negedge clk) begin
    if (or_watch && !or_held) begin
      held_or = cir_or;
      or_held = 1'b1;
    end else if (or_watch && cir_or !== held_or) begin
      fail("cir_or changed after a flush");
    end
    if (or_watch && or_held && corr_start) or_watch = 1'b0;
  end

  task automatic pulse_flush(input longint x);
    at_clock(x);
    flush <= 1'b1;
    or_watch = 1'b1;
    or_held  = 1'b0;
    at_clock(x + 1);
    flush <= 1'b0;
    writes_expected = 1'b0;
  endtask

  // Wait for clock c1 and compare the written CIR and the scale OR
  task automatic check_correlation(input string name);
    logic [HCE_CIR_H_WORD_WIDTH-1:0] want;
    int                              mismatches;
    while (clock_q < detect_clock) @(negedge clk);
    mismatches = 0;
    if (write_count != run_words) begin
      fail($sformatf("%s: %0d CIR writes, expected %0d", name, write_count, run_words));
    end
    if (last_write_clock >= detect_clock) begin
      fail($sformatf("%s: last write in clock c0 + %0d", name, last_write_clock - start_clock));
    end
    for (int word = 0; word < run_words; word++) begin
      want = expected_word(word);
      if (!written_flag[word]) begin
        fail($sformatf("%s: word %0d never written", name, word));
      end else if (written[word] !== want) begin
        mismatches++;
        if (mismatches <= 3) begin
          fail($sformatf("%s: word %0d is %h, expected %h", name, word, written[word], want));
        end
      end
    end
    if (cir_or !== h_or) begin
      fail($sformatf("%s: cir_or %h, expected %h", name, cir_or, h_or));
    end
    if (h_peak >= 64'sd1 << 29) full_scale_runs++;
    runs_checked++;
  endtask

  // Read every word back through the detector and host ports in turn
  task automatic read_back(input string name);
    logic [HCE_CIR_H_WORD_WIDTH-1:0] want;
    int                              word_q2;
    int                              word_q1;
    word_q1 = -1;
    word_q2 = -1;
    for (int slot = 0; slot < run_words + 2; slot++) begin
      @(posedge clk);
      det_rd_en  <= 1'b0;
      host_rd_en <= 1'b0;
      if (slot < run_words) begin
        if (slot % 2 == 0) begin
          det_rd_en   <= 1'b1;
          det_rd_addr <= HCE_CIR_WORD_BITS'(slot);
        end else begin
          host_rd_en   <= 1'b1;
          host_rd_addr <= HCE_CIR_WORD_BITS'(slot);
        end
      end
      @(negedge clk);
      if (word_q2 >= 0) begin
        want = expected_word(word_q2);
        if (cir_rd_data !== want) begin
          fail($sformatf(
               "%s: read back word %0d is %h, expected %h", name, word_q2, cir_rd_data, want));
        end
      end
      word_q2 = word_q1;
      word_q1 = slot < run_words ? slot : -1;
    end
    @(posedge clk);
  endtask

  task automatic direct_run(input string name, input int k, input int s, input data_mode_e data,
                            input code_mode_e code);
    pick_shape(k, s);
    pick_code(code);
    pick_symbol(data);
    model_cir();
    load_direct_words();
    direct = 1'b1;
    @(posedge clk);
    apply_settings();
    wait_clocks(2);
    start_correlation();
    check_correlation(name);
    read_back(name);
  endtask

  // A flush at a clock of a large run, then at once a run with a small P

  task automatic flush_then_small(input string name, input int flush_after);
    pick_shape(HCE_CIR_K_MAX, 2);
    pick_code(CodeSigns);
    pick_symbol(DataMatched);
    model_cir();
    load_direct_words();
    direct = 1'b1;
    @(posedge clk);
    apply_settings();
    wait_clocks(2);
    start_correlation();
    pulse_flush(start_clock + flush_after);

    // Settings of the new run from the clock after the flush
    run_kk = 1 << $urandom_range(0, 2);
    pick_shape(run_kk, HCE_CIR_P_MIN / (4 * run_kk));
    pick_code(CodeTernary);
    code_value[0]  = 1;
    code_bits[1:0] = 2'b01;
    pick_symbol(DataSmall);
    model_cir();
    load_direct_words();
    apply_settings();
    start_correlation();
    check_correlation(name);
    read_back(name);
    flush_runs++;
  endtask

  // Reset at a clock of a large run. No write may follow until the next
  // corr_start, which comes two clocks after the release.
  task automatic reset_then_small(input string name, input int reset_after);
    pick_shape(HCE_CIR_K_MAX, 2);
    pick_code(CodeSigns);
    pick_symbol(DataMatched);
    model_cir();
    load_direct_words();
    direct = 1'b1;
    @(posedge clk);
    apply_settings();
    wait_clocks(2);
    start_correlation();
    at_clock(start_clock + reset_after);
    #0.3;
    rst_n = 1'b0;
    writes_expected = 1'b0;
    wait_clocks(3);
    #0.3;
    rst_n = 1'b1;
    @(posedge clk);
    if (cir_or !== '0 || cir_wr_en !== 1'b0 || corr_rd_en !== 1'b0) begin
      fail($sformatf("%s: outputs not cleared by reset", name));
    end

    run_kk = 1 << $urandom_range(0, 2);
    pick_shape(run_kk, HCE_CIR_P_MIN / (4 * run_kk));
    pick_code(CodeTernary);
    pick_symbol(DataSmall);
    model_cir();
    load_direct_words();
    apply_settings();
    wait_clocks(1);
    start_correlation();
    check_correlation(name);
    read_back(name);
    reset_runs++;
  endtask

  // ==========================================================================
  // Accumulation run
  // ==========================================================================
  // The ADC word sampled at E(m) is driven in clock m - 1. Words of the run
  // add into the model symbol as they are driven.
  adc_mode_e adc_mode = AdcRandom;
  longint    acc_m0 = -1;
  longint    acc_m_last = -1;

  function automatic logic [HCE_CIR_ADC_WIDTH-1:0] adc_sample(input bit is_q);
    case (adc_mode)
      AdcRandom:  return HCE_CIR_ADC_WIDTH'($urandom);
      AdcFullPos: return HCE_CIR_ADC_WIDTH'(AdcMax);
      AdcFullNeg: return HCE_CIR_ADC_WIDTH'(AdcMin);
      default:    return is_q ? HCE_CIR_ADC_WIDTH'(AdcMax) : HCE_CIR_ADC_WIDTH'(AdcMin);
    endcase
  endfunction

  always @(posedge clk) begin
    logic   [AdcBus-1:0] word_i;
    logic   [AdcBus-1:0] word_q;
    longint              this_clock;
    longint              next_m;
    longint              offset;
    int                  n;
    this_clock = clock_q + 1;
    next_m = this_clock + 1;
    for (int lane = 0; lane < HCE_CIR_LANES; lane++) begin
      word_i[lane*HCE_CIR_ADC_WIDTH+:HCE_CIR_ADC_WIDTH] = adc_sample(1'b0);
      word_q[lane*HCE_CIR_ADC_WIDTH+:HCE_CIR_ADC_WIDTH] = adc_sample(1'b1);
    end
    adc_i <= word_i;
    adc_q <= word_q;
    if (acc_m0 >= 0 && next_m >= acc_m0 && next_m <= acc_m_last) begin
      offset = (next_m - acc_m0) % run_words;
      for (int lane = 0; lane < HCE_CIR_LANES; lane++) begin
        n = int'(offset) * 4 + lane;
        a_i[n] += int'(signed'(word_i[lane*HCE_CIR_ADC_WIDTH+:HCE_CIR_ADC_WIDTH]));
        a_q[n] += int'(signed'(word_q[lane*HCE_CIR_ADC_WIDTH+:HCE_CIR_ADC_WIDTH]));
      end
    end

    // Run control of clock m, after the edge that begins it
    if (acc_m0 >= 0 && this_clock >= acc_m0 && this_clock <= acc_m_last) begin
      acc_valid <= 1'b1;
      acc_first <= (this_clock - acc_m0) < run_words;
      acc_word  <= HCE_CIR_WORD_BITS'((this_clock - acc_m0) % run_words);
    end else begin
      acc_valid <= 1'b0;
      acc_first <= 1'b0;
      acc_word  <= '0;
    end
  end

  // Accumulate N symbols from a few clocks ahead. With stop_after >= 0 the
  // run is flushed that many words in and returns without a correlation.
  task automatic accumulate(input int symbols, input int stop_after);
    for (int n = 0; n < run_p; n++) begin
      a_i[n] = 0;
      a_q[n] = 0;
    end
    direct = 1'b0;
    @(posedge clk);
    apply_settings();

    // Two edges ahead, so the driver sees the window before its first word
    acc_m0 = clock_q + 3;
    acc_m_last = acc_m0 + longint'(symbols) * run_words - 1;
    if (stop_after >= 0) begin
      at_clock(acc_m0 + stop_after);
      flush <= 1'b1;
      acc_m0 = -1;
      @(posedge clk);
      flush <= 1'b0;
      return;
    end
    at_clock(acc_m_last + HCE_CIR_ACC_DRAIN - 1);
    acc_m0 = -1;
    model_cir();
    start_correlation();
    if (start_clock != acc_m_last + HCE_CIR_ACC_DRAIN) begin
      fail($sformatf("bench started the correlation at m_last + %0d", start_clock - acc_m_last));
    end
  endtask

  task automatic accum_run(input string name, input int k, input int s, input int symbols,
                           input adc_mode_e mode, input code_mode_e code);
    pick_shape(k, s);
    pick_code(code);
    adc_mode = mode;
    accumulate(symbols, -1);
    check_correlation(name);
    read_back(name);
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  always @(posedge clk) begin
    if (clock_q > WatchdogClocks) begin
      $error("watchdog: %0d clocks", clock_q);
      $finish;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int seed_arg;

  initial begin
    if ($value$plusargs("seed=%d", seed_arg)) void'($urandom(seed_arg));
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_clocks(4);

    // Corners of K and S, each with every symbol kind
    direct_run("K1 S16 random", 1, 16, DataRandom, CodeTernary);
    direct_run("K1 S16 full negative", 1, 16, DataFullNeg, CodeAllPos);
    direct_run("K1 S16 full positive", 1, 16, DataFullPos, CodeAllNeg);
    direct_run("K2 S16 random", 2, 16, DataRandom, CodeTernary);
    direct_run("K2 S16 matched", 2, 16, DataMatched, CodeSigns);
    direct_run("K31 S2 random", 31, 2, DataRandom, CodeTernary);
    direct_run("K31 S2 full negative", 31, 2, DataFullNeg, CodeAllNeg);
    direct_run("K31 S2 matched", 31, 2, DataMatched, CodeSigns);
    direct_run("K31 S16 random", 31, 16, DataRandom, CodeTernary);
    direct_run("K31 S16 sparse", 31, 16, DataSparse, CodeTernary);
    direct_run("K31 S16 full positive", 31, 16, DataFullPos, CodeAllPos);
    direct_run("K127 S1 random", 127, 1, DataRandom, CodeTernary);
    direct_run("K127 S1 full negative", 127, 1, DataFullNeg, CodeAllPos);
    direct_run("K127 S1 full positive", 127, 1, DataFullPos, CodeAllPos);
    direct_run("K127 S1 matched", 127, 1, DataMatched, CodeSigns);
    direct_run("K127 S2 random", 127, 2, DataRandom, CodeSigns);
    direct_run("K127 S2 full negative", 127, 2, DataFullNeg, CodeAllNeg);
    direct_run("K127 S2 matched", 127, 2, DataMatched, CodeSigns);
    direct_run("K16 S8 random", 16, 8, DataRandom, CodeTernary);
    direct_run("K4 S16 random", 4, 16, DataRandom, CodeTernary);

    // Random shapes, runs back to back
    for (int run = 0; run < RandomRuns; run++) begin
      data_mode_e data;
      code_mode_e code;
      data = data_mode_e'($urandom_range(0, 5));
      code = code_mode_e'($urandom_range(0, 3));
      pick_random_shape();
      direct_run($sformatf("random %0d K%0d S%0d", run, run_kk, run_ss), run_kk, run_ss, data,
                 code);
    end

    // Flush at several points of a large run, then a run with P = 64
    flush_then_small("flush 40 reads into group 1", 2 * HCE_CIR_K_MAX - 1 + 40);
    flush_then_small("flush after the first read", 1);
    flush_then_small("flush in group 0", 60);
    flush_then_small("flush in the writes of group 0", 200);
    flush_then_small("flush in the writes of group 1", 400);
    flush_then_small("flush before the last write",
                     2 * (2 * HCE_CIR_K_MAX - 1) - HCE_CIR_K_MAX + 129);

    // Reset in the reads and in the writes of a run, then a run with P = 64
    reset_then_small("reset in the reads", 100);
    reset_then_small("reset in the writes", 300);

    // Accumulation: first symbol only, full scale over 4,096 symbols, wrap
    accum_run("accumulate N1 K31 S2", 31, 2, 1, AdcRandom, CodeTernary);
    accum_run("accumulate N1 K127 S4", 127, 4, 1, AdcRandom, CodeTernary);
    accum_run("accumulate N3 K31 S2", 31, 2, 3, AdcRandom, CodeTernary);
    accum_run("accumulate N5 K16 S1", 16, 1, 5, AdcRandom, CodeSigns);
    accum_run("accumulate N4096 K1 S16 negative", 1, 16, HCE_CIR_N_MAX, AdcFullNeg, CodeAllPos);
    accum_run("accumulate N4096 K4 S4 mixed", 4, 4, HCE_CIR_N_MAX, AdcMixed, CodeSigns);
    accum_run("accumulate N4096 K2 S8 positive", 2, 8, HCE_CIR_N_MAX, AdcFullPos, CodeAllNeg);

    // Accumulation flushed in mid-run, then a new run at once
    pick_shape(31, 4);
    pick_code(CodeTernary);
    adc_mode = AdcFullNeg;
    accumulate(3, 200);
    accum_run("accumulate after flush", 16, 1, 2, AdcRandom, CodeTernary);

    wait_clocks(10);
    if (full_scale_runs < 5) fail($sformatf("only %0d runs reached |h| >= 2^29", full_scale_runs));
    if (errors == 0) begin
      $display("TEST PASSED: %0d runs, %0d after a flush, %0d after a reset, %0d near full scale",
               runs_checked, flush_runs, reset_runs, full_scale_runs);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
