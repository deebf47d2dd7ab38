// ============================================================================
// tb_cir_detect.sv  Unit testbench of the CIR detector and stamp
// ============================================================================

module tb_cir_detect;

  `include "hce_cir_params.vh"

  localparam int Lanes = HCE_CIR_LANES;
  localparam int WordWidth = HCE_CIR_H_WORD_WIDTH;
  localparam int HWidth = HCE_CIR_H_WIDTH;
  localparam int Words = HCE_CIR_WORDS;
  localparam int TapsMax = HCE_CIR_P_MAX;
  localparam int HoldCycles = 12;
  localparam int WatchdogCycles = 2_000_000;
  localparam int RandomCases = 120;

  typedef struct {
    string       name;
    int          words;
    int          ns;
    int          nl;
    int          w;
    int          nf;
    int          pf;
    logic [63:0] t0;
  } run_t;

  typedef struct {
    int          scale;
    int          peak_index;
    longint      peak_power;
    longint      noise;
    longint      thresh;
    bit          not_found;
    bit          at_start;
    int          edge_index;
    longint      edge_power;
    longint      before_power;
    int          frac;
    logic [79:0] ts;
  } result_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                            clk;
  logic                            rst_n;
  logic                            det_start;
  logic                            stamp_start;
  logic                            flush;
  logic [     HCE_CIR_WORD_BITS:0] run_words;
  logic [   HCE_CIR_TAU_WIDTH-1:0] run_ns;
  logic [    HCE_CIR_NL_WIDTH-1:0] run_nl;
  logic [     HCE_CIR_W_WIDTH-1:0] run_w;
  logic [    HCE_CIR_NF_WIDTH-1:0] run_nf;
  logic [    HCE_CIR_PF_WIDTH-1:0] run_pf;
  logic [ HCE_CIR_COUNT_WIDTH-1:0] run_t0;
  logic [              HWidth-1:0] cir_or;
  logic                            det_rd_en;
  logic [   HCE_CIR_WORD_BITS-1:0] det_rd_addr;
  logic [           WordWidth-1:0] rd_data;
  logic [ HCE_CIR_SCALE_WIDTH-1:0] det_scale;
  logic [   HCE_CIR_TAU_WIDTH-1:0] det_peak_index;
  logic [ HCE_CIR_POWER_WIDTH-1:0] det_peak_power;
  logic [ HCE_CIR_POWER_WIDTH-1:0] det_noise;
  logic [HCE_CIR_THRESH_WIDTH-1:0] det_thresh;
  logic                            det_not_found;
  logic                            det_edge_at_start;
  logic [   HCE_CIR_TAU_WIDTH-1:0] det_edge_index;
  logic [ HCE_CIR_POWER_WIDTH-1:0] det_edge_power;
  logic [ HCE_CIR_POWER_WIDTH-1:0] det_before_power;
  logic [  HCE_CIR_FRAC_WIDTH-1:0] stamp_frac;
  logic [    HCE_CIR_TS_WIDTH-1:0] stamp_ts;

  hce_cir_detect u_detect (
      .clk              (clk),
      .rst_n            (rst_n),
      .det_start        (det_start),
      .run_words        (run_words),
      .run_ns           (run_ns),
      .run_nl           (run_nl),
      .run_w            (run_w),
      .run_nf           (run_nf),
      .run_pf           (run_pf),
      .cir_or           (cir_or),
      .flush            (flush),
      .det_rd_en        (det_rd_en),
      .det_rd_addr      (det_rd_addr),
      .rd_data          (rd_data),
      .det_scale        (det_scale),
      .det_peak_index   (det_peak_index),
      .det_peak_power   (det_peak_power),
      .det_noise        (det_noise),
      .det_thresh       (det_thresh),
      .det_not_found    (det_not_found),
      .det_edge_at_start(det_edge_at_start),
      .det_edge_index   (det_edge_index),
      .det_edge_power   (det_edge_power),
      .det_before_power (det_before_power)
  );

  hce_cir_stamp u_stamp (
      .clk              (clk),
      .rst_n            (rst_n),
      .stamp_start      (stamp_start),
      .run_words        (run_words),
      .run_t0           (run_t0),
      .det_not_found    (det_not_found),
      .det_edge_at_start(det_edge_at_start),
      .det_edge_index   (det_edge_index),
      .det_edge_power   (det_edge_power),
      .det_before_power (det_before_power),
      .det_thresh       (det_thresh),
      .flush            (flush),
      .stamp_frac       (stamp_frac),
      .stamp_ts         (stamp_ts)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // CIR memory, data two clocks after the read
  // ---------------------------------------------------------------------------
  logic [WordWidth-1:0] memory[Words];
  logic [WordWidth-1:0] read_stage;

  always @(posedge clk) begin
    if (det_rd_en) read_stage <= memory[det_rd_addr];
    else read_stage <= 'x;
    rd_data <= read_stage;
  end

  // ---------------------------------------------------------------------------
  // Clock count and watchdog
  // ---------------------------------------------------------------------------
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  int      cir_i                [TapsMax];
  int      cir_q                [TapsMax];
  result_t previous_detect;
  result_t previous_stamp;
  int      flushes = 0;
  int      errors = 0;
  int      runs = 0;
  int      edge_offset = -1;
  int      seen_not_found = 0;
  int      seen_at_start = 0;
  int      seen_fraction = 0;
  int      seen_scale_top = 0;
  int      seen_wrap_window = 0;
  int      seen_wrap_edge = 0;
  int      seen_frac_small = 0;
  int      seen_frac_top = 0;

  function automatic int taps_of(run_t run);
    return 4 * run.words;
  endfunction

  function automatic int modulo(int value, int period);
    int r;
    r = value % period;
    return (r < 0) ? r + period : r;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the scale, power, peak, noise, threshold and edge
  // ---------------------------------------------------------------------------
  // m(v) = v XOR (v >>> 31), kept apart from the unsigned OR so that the
  // shift stays arithmetic
  function automatic int magnitude(int value);
    int sign;
    sign = value >>> 31;
    return value ^ sign;
  endfunction

  function automatic logic [31:0] magnitude_or(int taps);
    logic [31:0] value;
    value = '0;
    for (int tau = 0; tau < taps; tau++) begin
      value = value | magnitude(cir_i[tau]) | magnitude(cir_q[tau]);
    end
    return value;
  endfunction

  function automatic longint power_of(int tau, int scale);
    longint i;
    longint q;
    i = longint'(cir_i[tau] >>> scale);
    q = longint'(cir_q[tau] >>> scale);
    return i * i + q * q;
  endfunction

  function automatic result_t reference(run_t run);
    result_t r;
    int taps;
    int length;
    int bits;
    logic [31:0] ors;
    longint p[];
    longint sum;
    longint by_noise;
    longint by_peak;
    logic [79:0] position;

    taps = taps_of(run);
    ors  = magnitude_or(taps);
    bits = 0;
    for (int k = 0; k < 32; k++) if (ors[k]) bits = k + 1;
    r.scale = (bits > 17) ? bits - 17 : 0;

    p = new[taps];
    for (int tau = 0; tau < taps; tau++) p[tau] = power_of(tau, r.scale);

    r.peak_power = p[0];
    r.peak_index = 0;
    for (int tau = 1; tau < taps; tau++) begin
      if (p[tau] > r.peak_power) begin
        r.peak_power = p[tau];
        r.peak_index = tau;
      end
    end

    length = 1 << run.nl;
    sum = 0;
    for (int u = 0; u < length; u++) sum += p[(run.ns+u)%taps];
    r.noise = sum >> run.nl;

    by_noise = (longint'(run.nf) * r.noise) >> 8;
    by_peak = (longint'(run.pf) * r.peak_power) >> 8;
    r.thresh = (by_noise > by_peak) ? by_noise : by_peak;

    r.not_found = (r.peak_power == 0) || (r.thresh > r.peak_power);
    r.at_start = 1'b0;
    r.edge_index = 0;
    r.edge_power = 0;
    r.before_power = 0;
    r.frac = 0;
    r.ts = '0;
    if (!r.not_found) begin
      r.edge_index = -1;
      for (int u = 0; u <= run.w; u++) begin
        int tau;
        tau = modulo(r.peak_index - run.w + u, taps);
        if (p[tau] >= r.thresh) begin
          r.edge_index = tau;
          break;
        end
      end
      if (r.edge_index < 0) $fatal(1, "%s: model found no edge", run.name);
      r.edge_power   = p[r.edge_index];
      r.before_power = p[modulo(r.edge_index-1, taps)];
      if (r.before_power < r.thresh) begin
        r.frac = int'(((r.edge_power - r.thresh) << 16) / (r.edge_power - r.before_power));
      end else begin
        r.at_start = 1'b1;
      end
      position = (80'(r.edge_index) << 16) - 80'(r.frac);
      if (r.edge_index == 0 && r.frac != 0) position += 80'(taps) << 16;
      r.ts = {run.t0, 16'h0000} + position;
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic result_t seen_detect();
    result_t r;
    r.scale = det_scale;
    r.peak_index = det_peak_index;
    r.peak_power = det_peak_power;
    r.noise = det_noise;
    r.thresh = det_thresh;
    r.not_found = det_not_found;
    r.at_start = det_edge_at_start;
    r.edge_index = det_edge_index;
    r.edge_power = det_edge_power;
    r.before_power = det_before_power;
    return r;
  endfunction

  function automatic string describe_detect(result_t r);
    return $sformatf(
        "s %0d peak %0d at %0d q %0d T %0d nf %0b start %0b edge %0d p %0d pb %0d",
        r.scale,
        r.peak_power,
        r.peak_index,
        r.noise,
        r.thresh,
        r.not_found,
        r.at_start,
        r.edge_index,
        r.edge_power,
        r.before_power
    );
  endfunction

  function automatic bit same_detect(result_t a, result_t b);
    return a.scale == b.scale && a.peak_index == b.peak_index &&
        a.peak_power == b.peak_power && a.noise == b.noise && a.thresh == b.thresh &&
        a.not_found == b.not_found && a.at_start == b.at_start &&
        a.edge_index == b.edge_index && a.edge_power == b.edge_power &&
        a.before_power == b.before_power;
  endfunction

  task automatic fail(string text);
    errors++;
    $error("%s", text);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // ---------------------------------------------------------------------------
  // One run: load, start, check every clock to c4 and the read sequence
  // ---------------------------------------------------------------------------
  task automatic load_memory(run_t run);
    for (int word = 0; word < Words; word++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        int tau;
        tau = 4 * word + lane;
        if (word < run.words) begin
          memory[word][64*lane+:32] = cir_i[tau];
          memory[word][64*lane+32+:32] = cir_q[tau];
        end else begin
          // Words past P must never be read, so they hold the worst values
          memory[word][64*lane+:64] = {32'h8000_0000, 32'h7FFF_FFFF};
        end
      end
    end
  endtask

  task automatic run_case(run_t run, int flush_at = -1);
    result_t expect_detect;
    result_t seen;
    int c1;
    int c3;
    int c4;
    int flush_clock;
    int taps;
    int edge_words;
    int start_word;
    int reads[$];
    int read_clock[$];
    bit detect_loaded;
    bit stamp_loaded;

    taps = taps_of(run);
    expect_detect = reference(run);
    edge_words = (run.w + 4) / 4 + 1;
    start_word = modulo(expect_detect.peak_index - run.w - 1, taps) / 4;

    @(posedge clk);
    #1;
    load_memory(run);
    run_words = run.words;
    run_ns = run.ns;
    run_nl = run.nl;
    run_w = run.w;
    run_nf = run.nf;
    run_pf = run.pf;
    run_t0 = run.t0;
    cir_or = magnitude_or(taps);
    repeat ($urandom_range(3, 6)) @(posedge clk);
    #1;

    // A flush in clock f stops every load after the end of clock f
    c1 = cycle + 1;
    c3 = c1 + run.words + (run.w + 4) / 4 + HCE_CIR_DET_FIXED;
    c4 = c3 + HCE_CIR_STAMP_FIXED;
    flush_clock = (flush_at < 0) ? -1 : c1 + flush_at;
    detect_loaded = (flush_clock < 0) || (flush_clock >= c3);
    stamp_loaded = (flush_clock < 0) || (flush_clock >= c4);

    while (cycle < c4 + HoldCycles) begin
      @(posedge clk);
      #1;
      det_start = (cycle == c1);
      stamp_start = (cycle == c3) && detect_loaded;
      flush = (cycle == flush_clock);
      #1;

      if (det_rd_en) begin
        reads.push_back(det_rd_addr);
        read_clock.push_back(cycle);
        if (flush_clock >= 0 && cycle > flush_clock) begin
          fail($sformatf("%s: read of word %0d after the flush", run.name, det_rd_addr));
        end
      end

      seen = seen_detect();
      if (cycle < c3 || !detect_loaded) begin
        if (!same_detect(seen, previous_detect)) begin
          fail($sformatf(
               "%s: clock c1 + %0d: detector outputs changed before c3\n  seen %s\n  held %s",
               run.name,
               cycle - c1,
               describe_detect(
                   seen
               ),
               describe_detect(
                   previous_detect
               )
               ));
        end
      end else if (!same_detect(seen, expect_detect)) begin
        fail($sformatf(
             "%s: clock c3 + %0d:\n  seen     %s\n  expected %s",
             run.name,
             cycle - c3,
             describe_detect(
                 seen
             ),
             describe_detect(
                 expect_detect
             )
             ));
      end

      if (cycle < c4 || !stamp_loaded) begin
        if (stamp_frac !== previous_stamp.frac[15:0] || stamp_ts !== previous_stamp.ts) begin
          fail($sformatf("%s: clock c1 + %0d: stamp outputs changed before c4", run.name, cycle - c1
               ));
        end
      end else if (stamp_frac !== expect_detect.frac[15:0] || stamp_ts !== expect_detect.ts) begin
        fail($sformatf(
             "%s: clock c4 + %0d: g %0d TS %h, expected g %0d TS %h",
             run.name,
             cycle - c4,
             stamp_frac,
             stamp_ts,
             expect_detect.frac,
             expect_detect.ts
             ));
      end
    end
    det_start = 1'b0;
    stamp_start = 1'b0;
    flush = 1'b0;

    if (detect_loaded) previous_detect = expect_detect;
    if (stamp_loaded) previous_stamp = expect_detect;
    runs++;
    if (flush_clock >= 0) begin
      flushes++;
      $display("%s: flushed at c1 + %0d after %0d reads", run.name, flush_at, reads.size());
      return;
    end

    // Statistics pass from c1, then one edge pass at a fixed offset
    if (reads.size() != run.words + edge_words) begin
      fail($sformatf(
           "%s: %0d reads, expected %0d + %0d", run.name, reads.size(), run.words, edge_words));
    end else begin
      for (int k = 0; k < run.words; k++) begin
        if (read_clock[k] != c1 + k || reads[k] != k) begin
          fail($sformatf(
               "%s: statistics read %0d of word %0d at c1 + %0d",
               run.name,
               k,
               reads[k],
               read_clock[k] - c1
               ));
        end
      end
      if (edge_offset < 0) edge_offset = read_clock[run.words] - (c1 + run.words);
      for (int k = 0; k < edge_words; k++) begin
        int index;
        index = run.words + k;
        if (read_clock[index] != c1 + run.words + edge_offset + k ||
            reads[index] != (start_word + k) % run.words) begin
          fail($sformatf(
               "%s: edge read %0d of word %0d at c1 + %0d, expected word %0d at %0d",
               run.name,
               k,
               reads[index],
               read_clock[index] - c1,
               (start_word + k) % run.words,
               run.words + edge_offset + k
               ));
        end
      end
      if (read_clock[$] >= c3) fail($sformatf("%s: read after c3", run.name));
    end

    if (expect_detect.not_found) seen_not_found++;
    if (expect_detect.at_start) seen_at_start++;
    if (!expect_detect.not_found && !expect_detect.at_start) seen_fraction++;
    if (expect_detect.scale == 14) seen_scale_top++;
    if (expect_detect.frac > 0 && expect_detect.frac <= 16) seen_frac_small++;
    if (expect_detect.frac == 65535) seen_frac_top++;
    if (expect_detect.peak_index - run.w < 0) seen_wrap_window++;
    if (!expect_detect.not_found && expect_detect.edge_index == 0 && expect_detect.frac != 0) begin
      seen_wrap_edge++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // CIR shapes
  // ---------------------------------------------------------------------------
  function automatic int random_value(int bits);
    // Signed value of at most the given bit length of its magnitude
    if (bits <= 0) return 0;
    return int'($urandom) >>> (32 - bits);
  endfunction

  task automatic fill_zero();
    for (int tau = 0; tau < TapsMax; tau++) begin
      cir_i[tau] = 0;
      cir_q[tau] = 0;
    end
  endtask

  task automatic fill_noise(int taps, int bits);
    for (int tau = 0; tau < taps; tau++) begin
      cir_i[tau] = random_value(bits);
      cir_q[tau] = random_value(bits);
    end
  endtask

  // A path whose power rises over a few taps ahead of its peak
  task automatic add_path(int taps, int at, int amplitude, int rise);
    for (int k = 0; k <= rise; k++) begin
      int tau;
      longint value;
      tau = modulo(at - k, taps);
      value = longint'(amplitude) / (k + 1);
      cir_i[tau] = int'(value);
      cir_q[tau] = int'(-value / 2);
    end
  endtask

  // Exact power at one tap, as a sum of two squares found by search
  function automatic bit set_power(int tau, longint target);
    for (longint i = 0; i * i <= target; i++) begin
      longint rest;
      longint q;
      rest = target - i * i;
      q = longint'($sqrt(real'(rest)));
      while (q * q > rest) q--;
      while ((q + 1) * (q + 1) <= rest) q++;
      if (q * q == rest) begin
        cir_i[tau] = int'(i);
        cir_q[tau] = -int'(q);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic set_near_power(int tau, longint target);
    longint value;
    value = target;
    while (!set_power(tau, value)) value++;
  endtask

  function automatic run_t base_run(string name, int words);
    run_t run;
    run.name = name;
    run.words = words;
    run.ns = 0;
    run.nl = 4;
    run.w = 32;
    run.nf = 16'h0300;
    run.pf = 8'h40;
    run.t0 = {$urandom, $urandom} & ~64'd3;
    return run;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  task automatic directed_cases();
    run_t   run;
    longint big;

    // Shortest and longest symbols with a clean path
    run = base_run("p64_path", 16);
    fill_zero();
    fill_noise(64, 6);
    add_path(64, 40, 5000, 4);
    run_case(run);

    run = base_run("p2048_path", 512);
    fill_noise(2048, 10);
    add_path(2048, 1500, 1_000_000, 8);
    run.nl = 10;
    run.ns = 100;
    run_case(run);

    // All-zero CIR
    run = base_run("all_zero", 16);
    fill_zero();
    run_case(run);
    run = base_run("all_zero_p2048", 512);
    run.nl = 0;
    run_case(run);

    // T above the peak, through the noise factor on a flat CIR
    run = base_run("thresh_over_peak", 32);
    fill_zero();
    for (int tau = 0; tau < 128; tau++) begin
      cir_i[tau] = 300;
      cir_q[tau] = -200;
    end
    run.nf = 16'hFFFF;
    run.nl = 7;
    run_case(run);

    // Edge at the window start, every tap over T
    run = base_run("edge_at_start", 64);
    fill_zero();
    for (int tau = 0; tau < 256; tau++) begin
      cir_i[tau] = 1000 + tau;
      cir_q[tau] = 17;
    end
    run.nf = 0;
    run.pf = 1;
    run.w  = 20;
    run_case(run);

    // T of zero with a nonzero peak
    run = base_run("thresh_zero", 16);
    fill_zero();
    cir_i[30] = 9;
    run.nf = 0;
    run.pf = 0;
    run.w = 5;
    run_case(run);

    // Windows that wrap below tau = 0
    for (int at = 0; at < 6; at++) begin
      run = base_run($sformatf("wrap_window_%0d", at), 16);
      fill_zero();
      fill_noise(64, 3);
      add_path(64, at, 4000, 6);
      add_path(64, 60, 1500, 1);
      run.w  = 20;
      run.pf = 8'h20;
      run_case(run);
    end

    // Search lengths of 1, P / 2 and 1,023
    run = base_run("w_1", 16);
    fill_zero();
    fill_noise(64, 4);
    add_path(64, 33, 3000, 3);
    run.w = 1;
    run_case(run);
    run   = base_run("w_half_p64", 16);
    run.w = 32;
    run_case(run);
    run = base_run("w_half_p512", 128);
    fill_noise(512, 4);
    add_path(512, 7, 30000, 12);
    add_path(512, 300, 8000, 2);
    run.w  = 256;
    run.pf = 8'h08;
    run_case(run);
    run = base_run("w_1023", 512);
    fill_noise(2048, 5);
    add_path(2048, 1000, 80000, 5);
    add_path(2048, 1100, 30000, 2);
    run.w  = 1023;
    run.pf = 8'h10;
    run_case(run);
    run = base_run("w_1023_wrap", 512);
    fill_noise(2048, 5);
    add_path(2048, 20, 80000, 5);
    add_path(2048, 1050, 30000, 2);
    run.w  = 1023;
    run.pf = 8'h10;
    run_case(run);

    // Peak ties across lanes and words, the lowest index wins
    for (int variant = 0; variant < 4; variant++) begin
      int first_tap;
      run = base_run($sformatf("peak_tie_%0d", variant), 32);
      fill_zero();
      fill_noise(128, 4);
      first_tap = 37 + variant;
      cir_i[first_tap] = 700;
      cir_q[first_tap] = -300;
      cir_i[first_tap+1] = -300;
      cir_q[first_tap+1] = 700;
      cir_i[first_tap+variant*4+2] = 700;
      cir_q[first_tap+variant*4+2] = 300;
      cir_i[100] = -700;
      cir_q[100] = -300;
      run.w = 10;
      run_case(run);
    end

    // Noise windows that wrap, of lengths 1 and 1,024
    run = base_run("noise_wrap", 64);
    fill_noise(256, 8);
    add_path(256, 128, 20000, 4);
    run.ns = 250;
    run.nl = 5;
    run_case(run);
    run = base_run("noise_nl0", 64);
    run.ns = 255;
    run.nl = 0;
    run_case(run);
    run = base_run("noise_nl10_wrap", 512);
    fill_noise(2048, 8);
    add_path(2048, 500, 200000, 6);
    run.ns = 2000;
    run.nl = 10;
    run_case(run);
    run = base_run("noise_nl10_full", 256);
    fill_noise(1024, 8);
    add_path(1024, 500, 200000, 6);
    run.ns = 1;
    run.nl = 10;
    run_case(run);

    // Factors at zero and full scale
    for (int variant = 0; variant < 4; variant++) begin
      run = base_run($sformatf("factors_%0d", variant), 32);
      fill_noise(128, 9);
      add_path(128, 90, 30000, 5);
      run.nf = variant[0] ? 16'hFFFF : 16'h0000;
      run.pf = variant[1] ? 8'hFF : 8'h00;
      run.ns = 0;
      run.nl = 6;
      run_case(run);
    end

    // Scale 0 and 14 with full-scale values of both signs
    run = base_run("scale_0", 16);
    fill_zero();
    cir_i[10] = 65535;
    cir_q[10] = -65536;
    cir_i[9] = 40000;
    cir_q[9] = -1;
    cir_i[63] = -65536;
    cir_q[63] = 65535;
    run.w = 30;
    run_case(run);
    run = base_run("scale_14_negative", 16);
    fill_noise(64, 20);
    cir_i[21] = 32'sh8000_0000;
    cir_q[21] = 32'sh8000_0000;
    cir_i[20] = 32'sh8000_0001;
    cir_q[20] = 32'sh7FFF_FFFF;
    run.w = 12;
    run_case(run);
    run = base_run("scale_14_positive", 16);
    fill_noise(64, 31);
    cir_i[5] = 32'sh7FFF_FFFF;
    cir_q[5] = 32'sh7FFF_FFFF;
    run.w = 30;
    run_case(run);
    run = base_run("scale_14_noise_full", 512);
    fill_noise(2048, 32);
    run.nl = 10;
    run.ns = 1500;
    run.nf = 16'hFFFF;
    run_case(run);

    // Fractions near 0 and 2^16 - 1, T set by PF alone
    big = 4_000_000;
    for (int variant = 0; variant < 5; variant++) begin
      longint edge_power;
      longint before_power;
      run = base_run($sformatf("fraction_%0d", variant), 16);
      fill_zero();
      if (!set_power(40, big)) $fatal(1, "no squares for %0d", big);
      case (variant)
        0: begin
          edge_power   = big / 2;
          before_power = 0;
        end
        1: begin
          edge_power   = big / 2 + 2;
          before_power = big / 2 - 65534;
        end
        2: begin
          edge_power   = big / 2 + 1;
          before_power = big / 2 - 65535;
        end
        3: begin
          edge_power   = big / 2 + 80000;
          before_power = big / 2 - 1;
        end
        default: begin
          edge_power   = big - 1;
          before_power = big / 2 - 1;
        end
      endcase
      while (!set_power(35, edge_power)) edge_power++;
      while (!set_power(34, before_power)) before_power--;
      run.pf = 8'h80;
      run.nf = 0;
      run.w  = 8;
      run_case(run);
    end

    // Edge at tap 0 with a fraction, so the position wraps to P 2^16 - g
    for (int variant = 0; variant < 3; variant++) begin
      run = base_run($sformatf("edge_tap0_%0d", variant), 16 << variant);
      fill_zero();
      set_near_power(2, big);
      set_near_power(1, big - 1000);
      set_near_power(0, big / 2 + 12345 * (variant + 1));
      set_near_power(4 * run.words - 1, big / 4);
      run.pf = 8'h80;
      run.nf = 0;
      run.w  = 6;
      run.t0 = (variant == 2) ? 64'hFFFF_FFFF_FFFF_FFFC : run.t0;
      run_case(run);
    end

    // Timestamp carries across the 32-bit halves
    run = base_run("t0_carry", 16);
    run.t0 = 64'h0000_0001_FFFF_FFFC;
    fill_zero();
    add_path(64, 50, 9000, 5);
    run_case(run);
  endtask

  // ---------------------------------------------------------------------------
  // Random cases
  // ---------------------------------------------------------------------------
  task automatic random_case(int index);
    run_t run;
    int   taps;
    int   paths;
    int   floor_bits;
    int   lengths;

    run.name = $sformatf("random_%0d", index);
    run.words = $urandom_range(0, 3) == 0 ? 16 << $urandom_range(0, 5) : $urandom_range(16, 512);
    taps = taps_of(run);
    run.w = $urandom_range(1, (taps / 2 < 1023) ? taps / 2 : 1023);
    if ($urandom_range(0, 4) == 0) run.w = (taps / 2 < 1023) ? taps / 2 : 1023;
    lengths = 0;
    while ((2 << lengths) <= taps && lengths < HCE_CIR_NL_MAX) lengths++;
    run.nl = $urandom_range(0, lengths);
    run.ns = $urandom_range(0, taps - 1);
    run.nf = $urandom_range(0, 3) == 0 ? $urandom_range(0, 16'hFFFF) : $urandom_range(0, 16'h0800);
    run.pf = $urandom_range(0, 255);
    run.t0 = {$urandom, $urandom} & ~64'd3;

    fill_zero();
    floor_bits = $urandom_range(0, 24);
    fill_noise(taps, floor_bits);
    paths = $urandom_range(0, 4);
    for (int k = 0; k < paths; k++) begin
      int amplitude;
      amplitude = random_value($urandom_range(floor_bits, 31));
      add_path(taps, $urandom_range(0, taps - 1), amplitude, $urandom_range(0, 10));
    end
    // Coarse values make equal powers likely
    if ($urandom_range(0, 5) == 0) begin
      for (int tau = 0; tau < taps; tau++) begin
        cir_i[tau] = (cir_i[tau] >>> 20) <<< 20;
        cir_q[tau] = (cir_q[tau] >>> 20) <<< 20;
      end
    end
    run_case(run, ($urandom_range(0, 15) == 0) ? $urandom_range(0, taps / 4 + 300) : -1);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    det_start = 1'b0;
    stamp_start = 1'b0;
    flush = 1'b0;
    run_words = 10'd16;
    run_ns = '0;
    run_nl = '0;
    run_w = 10'd1;
    run_nf = '0;
    run_pf = '0;
    run_t0 = '0;
    cir_or = '0;
    previous_detect = '{default: 0};
    previous_stamp = '{default: 0};
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #1;
    if (!same_detect(seen_detect(), previous_detect) || stamp_frac !== '0 || stamp_ts !== '0) begin
      fail("outputs not zero after reset");
    end

    directed_cases();
    for (int index = 0; index < RandomCases; index++) random_case(index);

    if (seen_not_found == 0 || seen_at_start == 0 || seen_fraction == 0 || seen_scale_top == 0 ||
        seen_wrap_window == 0 || seen_wrap_edge == 0 || seen_frac_small == 0 ||
        seen_frac_top == 0) begin
      fail($sformatf(
           "corner not reached: not found %0d, at start %0d, fraction %0d, s = 14 %0d, window wrap %0d, edge wrap %0d, g small %0d, g top %0d",
           seen_not_found,
           seen_at_start,
           seen_fraction,
           seen_scale_top,
           seen_wrap_window,
           seen_wrap_edge,
           seen_frac_small,
           seen_frac_top
           ));
    end
    if (errors == 0) begin
      $display("TEST PASSED: %0d runs, %0d not found, %0d at start, %0d with a fraction", runs,
               seen_not_found, seen_at_start, seen_fraction);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
