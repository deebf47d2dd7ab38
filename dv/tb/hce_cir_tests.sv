// ============================================================================
// hce_cir_tests.sv  Run tests of the CIR accumulator top
// ============================================================================

`timescale 1ps/1ps

package hce_cir_tests_pkg;

  import hce_cir_tb_pkg::*;

  // ==========================================================================
  // Common steps
  // ==========================================================================
  virtual class hce_cir_run_test extends hce_cir_test_base;
    function new(string name, hce_cir_env env);
      super.new(name, env);
    endfunction

    function hce_cir_config draw(int unsigned max_period, int unsigned max_samples);
      hce_cir_config value;
      value = new();
      value.max_period = max_period;
      value.max_samples = max_samples;
      if (!value.randomize())
        $fatal(1, "configuration could not be drawn");
      return value;
    endfunction

    function void draw_channel(hce_cir_config value);
      hce_cir_channel channel;
      channel = env.adc.channel;
      if (!channel.randomize())
        $fatal(1, "channel could not be drawn");
      channel.kind = HCE_CIR_STIM_PREAMBLE;
      channel.build(value);
    endfunction

    function void random_host();
      case ($urandom_range(3))
        0: env.axi.set_random(0, 100);
        1: env.axi.set_random(2, 70);
        2: env.axi.set_random(4, 50, 2);
        default: env.axi.set_random(1, 85, 1);
      endcase
    endfunction

    function int random_mode();
      return $urandom_range(HCE_CIR_START_TRIGGER, HCE_CIR_START_NOW);
    endfunction

    // A directed configuration with every field in range
    function hce_cir_config sized(int unsigned k, int unsigned s, int unsigned n);
      hce_cir_config value;
      value = draw(2048, 4096);
      value.set_size(k, s, n);
      return value;
    endfunction
  endclass

  // ==========================================================================
  // smoke: constants, reset values and two short runs
  // ==========================================================================
  class hce_cir_test_smoke extends hce_cir_run_test;
    function new(hce_cir_env env);
      super.new("smoke", env);
    endfunction

    task body();
      hce_cir_axi_item items[$];
      hce_cir_run_t    run;
      bit              okay;
      hce_cir_config   value;

      for (bit [14:0] addr = 0; addr < 15'h0100; addr += 4)
        items.push_back(read(addr));
      foreach (items[index])
        wait_item(items[index]);
      scoreboard.check(items[0].rdata == HCE_CIR_ID_VALUE,
                       $sformatf("ID reads 0x%08h", items[0].rdata));
      scoreboard.check(items[1].rdata == HCE_CIR_LEADS_VALUE,
                       $sformatf("LEADS reads 0x%08h", items[1].rdata));
      scoreboard.check(items[2].rdata == 200, $sformatf("DONE_FIXED reads %0d", items[2].rdata));

      // Reset configuration: c(0) = 0, so the CIR is zero and no edge is found
      env.adc.channel.set_constant(300, -200);
      start_wait(HCE_CIR_START_NOW, run, okay);
      scoreboard.check(okay, "start with the reset configuration accepted");
      wait_done("reset configuration run");
      read_out(64);
      scoreboard.check(last_result[1], "reset configuration run gives NOT_FOUND");

      env.axi.set_random(2, 70);
      value = draw(256, 1024);
      draw_channel(value);
      run_once(value, HCE_CIR_START_NOW, "short run", run);
    endtask
  endclass

  // ==========================================================================
  // random_run: drawn configurations, start modes and host timing
  // ==========================================================================
  class hce_cir_test_random_run extends hce_cir_run_test;
    int unsigned runs;
    int unsigned max_samples;

    function new(hce_cir_env env, string name = "random_run", int unsigned runs = 3,
                 int unsigned max_samples = 0);
      super.new(name, env);
      this.runs = runs;
      this.max_samples = max_samples;
    endfunction

    virtual function longint clock_limit();
      return 150000 + longint'(runs) * max_samples / 2;
    endfunction

    task body();
      hce_cir_config value;
      hce_cir_run_t  run;
      for (int index = 0; index < runs; index++) begin
        random_host();
        if ($urandom_range(3) == 0)
          void'(write(HCE_CIR_IRQ_EN, 32'($urandom_range(31))));
        if (max_samples > 0)
          value = draw(2048, max_samples);
        else
          value = draw(($urandom_range(3) == 0) ? 2048 : 512, ($urandom_range(3) == 0) ? 8192 : 2048);
        draw_channel(value);
        if ($urandom_range(7) == 0)
          env.adc.channel.kind = HCE_CIR_STIM_NOISE;
        run_once(value, random_mode(), $sformatf("run %0d", index), run);
        if ($urandom_range(1) == 1)
          void'(write(HCE_CIR_STATUS, 32'($urandom_range(31))));
      end
    endtask
  endclass

  // ==========================================================================
  // start_modes: one run in each mode
  // ==========================================================================
  class hce_cir_test_start_modes extends hce_cir_run_test;
    function new(hce_cir_env env);
      super.new("start_modes", env);
    endfunction

    task body();
      hce_cir_config value;
      hce_cir_run_t  run;
      int            modes[$];
      modes = '{HCE_CIR_START_NOW, HCE_CIR_START_AT_TIME, HCE_CIR_START_TRIGGER};
      modes.shuffle();
      void'(write(HCE_CIR_IRQ_EN, 32'h1F));
      foreach (modes[index]) begin
        random_host();
        value = draw(512, 1024);
        draw_channel(value);
        run_once(value, modes[index], $sformatf("mode %0d", modes[index]), run);
        scoreboard.check(run.valid && run.t0 % 4 == 0,
                         $sformatf("mode %0d run has t0 %0d", modes[index], run.t0));
        clear_status();
      end
    endtask
  endclass

  // ==========================================================================
  // sizes: P = 64 and 2,048, K = 1 and 127, S = 1 and 16
  // ==========================================================================
  class hce_cir_test_sizes extends hce_cir_run_test;
    function new(hce_cir_env env);
      super.new("sizes", env);
    endfunction

    virtual function longint clock_limit();
      return 150000;
    endfunction

    task body();
      int unsigned   shapes[$][3];
      hce_cir_config value;
      hce_cir_run_t  run;
      shapes = '{'{1, 16, 2}, '{16, 1, 3}, '{4, 4, 1}, '{32, 16, 1}, '{64, 8, 1},
                 '{127, 1, 2}, '{127, 4, 1}, '{8, 16, 1}};
      shapes.shuffle();
      env.axi.set_random(1, 90);
      foreach (shapes[index]) begin
        value = sized(shapes[index][0], shapes[index][1], shapes[index][2]);
        draw_channel(value);
        run_once(value, random_mode(), $sformatf("size K %0d S %0d", value.code_len,
                                                  value.spacing), run);
      end
    endtask
  endclass

  // ==========================================================================
  // full_scale: N = 1 and 4,096 at full scale of both signs
  // ==========================================================================
  class hce_cir_test_full_scale extends hce_cir_run_test;
    int unsigned symbols;

    function new(hce_cir_env env, string name, int unsigned symbols);
      super.new(name, env);
      this.symbols = symbols;
    endfunction

    virtual function longint clock_limit();
      return 40000 + 4 * 16 * longint'(symbols) * 3;
    endfunction

    task body();
      hce_cir_config value;
      hce_cir_run_t  run;
      int            kinds[$];

      // The long runs take the constant inputs of both signs, whose sums
      // reach the extremes of the accumulator
      if (symbols > 1)
        kinds = '{0, 1};
      else
        kinds = '{0, 1, 2, 3};
      kinds.shuffle();
      env.axi.set_random(1, 90);
      foreach (kinds[index]) begin
        // K = 16, S = 1 gives the largest sum a P = 64 run can hold
        value = sized(16, 1, symbols);
        case (kinds[index])
          0: begin
            for (int i = 0; i < 127; i++)
              value.set_code(i, 1);
            env.adc.channel.set_constant(2047, 2047);
          end
          1: begin
            for (int i = 0; i < 127; i++)
              value.set_code(i, 1);
            env.adc.channel.set_constant(-2048, -2048);
          end
          2: begin
            env.adc.channel.kind = HCE_CIR_STIM_FULL_CODE;
            env.adc.channel.full_sign = 1;
          end
          default: begin
            env.adc.channel.kind = HCE_CIR_STIM_FULL_CODE;
            env.adc.channel.full_sign = -1;
          end
        endcase
        if (kinds[index] >= 2)
          env.adc.channel.build(value);
        run_full(value, kinds[index]);
      end
    endtask

    task run_full(hce_cir_config value, int kind);
      hce_cir_run_t run;
      bit           okay;
      cfg = value;
      configure(value, 0);
      $display("full scale kind %0d at clock %0d: %s, %s", kind, now(), value.describe(),
               env.adc.channel.describe());
      start_wait(HCE_CIR_START_NOW, run, okay);
      scoreboard.check(okay, "full scale start accepted");
      wait_done($sformatf("full scale kind %0d", kind));
      read_out(value.period());
    endtask
  endclass

  // ==========================================================================
  // detect_corners: zero input, no edge, edge at window start, wrapping
  // windows and peak ties
  // ==========================================================================
  class hce_cir_test_detect_corners extends hce_cir_run_test;
    function new(hce_cir_env env);
      super.new("detect_corners", env);
    endfunction

    virtual function longint clock_limit();
      return 150000;
    endfunction

    task body();
      hce_cir_config value;
      hce_cir_run_t  run;
      int            found;
      int            tau;
      env.axi.set_random(1, 80);

      // All-zero input
      value = sized(31, 2, 2);
      env.adc.channel.kind = HCE_CIR_STIM_ZERO;
      run_once(value, HCE_CIR_START_NOW, "zero input", run);
      scoreboard.check(last_result[1], "zero input gives NOT_FOUND");

      // Noise threshold above the peak: the noise window holds the whole
      // symbol and NF is its largest value
      value = sized(16, 4, 2);
      value.noise_start = $urandom_range(255);
      value.noise_log = 8;
      value.noise_factor = 65535;
      value.peak_factor = $urandom_range(255);
      env.adc.channel.kind = HCE_CIR_STIM_NOISE;
      run_once(value, HCE_CIR_START_NOW, "threshold above the peak", run);
      scoreboard.check(last_result[1], "threshold above the peak gives NOT_FOUND");

      // A flat CIR: every tap is a peak, the lowest index wins, and the tap
      // before the window passes the threshold too
      value = sized(8, 8, 1);
      for (int i = 0; i < 127; i++)
        value.set_code(i, (i % 3 == 1) ? -1 : 1);
      value.search = $urandom_range(value.search_limit(), 1);
      value.noise_factor = $urandom_range(256);
      env.adc.channel.set_constant(1000 - $urandom_range(2000), 700);
      run_once(value, HCE_CIR_START_NOW, "flat CIR", run);
      scoreboard.check(last_result[2], "flat CIR gives EDGE_AT_START");
      scoreboard.check(last_peak == 0, $sformatf("flat CIR peak at tau 0, seen %0d", last_peak));

      // Two equal paths: the peak is the lower tau
      value = sized(1, 16, 1);
      value.set_code(0, 1);
      value.peak_factor = 200;
      value.noise_factor = 0;
      value.search = 3;
      value.start_time = 4 * (now() + 300);
      tau = $urandom_range(40, 10);
      env.adc.channel.set_single(value, int'((value.start_time + tau) % 64), 900, -400);
      env.adc.channel.paths = 2;
      env.adc.channel.path_delay[1] = (value.start_time + tau + 17) % 64;
      env.adc.channel.path_i[1] = 900;
      env.adc.channel.path_q[1] = -400;
      env.adc.channel.build(value);
      run_at(value, "peak tie");
      scoreboard.check(last_peak == tau, $sformatf("tied peaks at %0d and %0d, PEAK_INDEX %0d",
                                                   tau, tau + 17, last_peak));

      // Search window and noise window that wrap past tau 0
      value = sized(4, 16, 2);
      value.search = $urandom_range(value.search_limit(), 40);
      value.noise_log = 6;
      value.noise_start = value.period() - $urandom_range(40, 1);
      value.peak_factor = 40;
      value.noise_factor = 256;
      value.start_time = 4 * (now() + 300);
      tau = $urandom_range(30, 2);
      env.adc.channel.set_single(value, int'((value.start_time + tau) % value.period()), 1200, 300, 3);
      env.adc.channel.paths = 2;
      env.adc.channel.path_delay[1] = (value.start_time + value.period() - 10) % value.period();
      env.adc.channel.path_i[1] = 200;
      env.adc.channel.path_q[1] = 100;
      env.adc.channel.noise = 4;
      env.adc.channel.build(value);
      run_at(value, "wrapping windows");
      scoreboard.check(last_peak < value.search, $sformatf("wrapping search window: peak %0d below W %0d",
                                                           last_peak, value.search));
    endtask

    // A start at a known time, so a path position gives a known tau
    task run_at(hce_cir_config value, string what);
      hce_cir_run_t run;
      bit           okay;
      cfg = value;
      configure(value, 1);
      $display("%s at clock %0d: %s, start time %0d, %s", what, now(), value.describe(),
               value.start_time, env.adc.channel.describe());
      start_wait(HCE_CIR_START_AT_TIME, run, okay);
      scoreboard.check(okay, $sformatf("%s: start at time accepted", what));
      if (!okay)
        return;
      wait_done(what);
      read_out(value.period());
    endtask
  endclass

  // ==========================================================================
  // abort_phases: an abort in every phase, each followed at once by a start
  // with P = 64
  // ==========================================================================
  class hce_cir_test_abort_phases extends hce_cir_run_test;
    int unsigned phases_hit[6];

    function new(hce_cir_env env);
      super.new("abort_phases", env);
    endfunction

    virtual function longint clock_limit();
      return 150000;
    endfunction

    function int phase_at(longint x, longint accepted, hce_cir_run_t run, hce_cir_config value);
      longint correlate_end;
      correlate_end = run.m_last + value.spacing * (2 * value.code_len - 1) - value.code_len + 139;
      if (x < accepted)
        return HCE_CIR_IDLE;
      if (x < run.t0 / 4)
        return HCE_CIR_ARMED;
      if (x <= run.m_last)
        return HCE_CIR_ACCUMULATE;
      if (x < correlate_end)
        return HCE_CIR_CORRELATE;
      if (x < run.d)
        return HCE_CIR_DETECT;
      return HCE_CIR_DONE;
    endfunction

    task body();
      hce_cir_config   first_config;
      hce_cir_config   next_config;
      hce_cir_run_t    run;
      hce_cir_axi_item item;
      hce_cir_axi_item abort_item;
      hce_cir_axi_item start_item;
      longint          accepted;
      longint          low;
      longint          high;
      longint          x;
      longint          correlate_end;
      int              phases[$];
      int              hit;

      phases = '{HCE_CIR_ARMED, HCE_CIR_ACCUMULATE, HCE_CIR_CORRELATE, HCE_CIR_DETECT, HCE_CIR_DONE};
      phases.shuffle();
      phases.push_back(HCE_CIR_IDLE);
      foreach (phases[index]) begin
        // Large run near full scale, K = 127, S = 2
        first_config = sized(127, 2, $urandom_range(2, 1));
        first_config.start_time = 4 * (now() + 120 + $urandom_range(60));
        if ($urandom_range(1) == 1)
          next_config = sized(1, 16, $urandom_range(3, 1));
        else
          next_config = sized(16, 1, $urandom_range(3, 1));
        env.axi.set_random(2, 70);
        configure(first_config, 1);
        env.adc.channel.kind = HCE_CIR_STIM_FULL_CODE;
        env.adc.channel.full_sign = ($urandom_range(1) == 1) ? 1 : -1;
        env.adc.channel.build(first_config);
        wait_writes();
        if (phases[index] == HCE_CIR_IDLE) begin
          item = abort();
          wait_item(item);
          accepted = now() + 1;
          x = now() + 4;
        end else begin
          item = start(HCE_CIR_START_AT_TIME);
          wait_accepted(item);
          accepted = item.accept_k;
          run = model_run();
          scoreboard.check(item.expected_resp == HCE_CIR_OKAY && run.valid && run.d > 0,
                           "first_config run accepted");
          correlate_end = run.m_last + first_config.spacing * (2 * first_config.code_len - 1) - first_config.code_len + 139;
          case (phases[index])
            HCE_CIR_ARMED:      begin low = accepted + 40; high = run.t0 / 4 - 1; end
            HCE_CIR_ACCUMULATE: begin low = run.t0 / 4; high = run.m_last; end
            HCE_CIR_CORRELATE:  begin low = run.m_last + 1; high = correlate_end - 1; end
            HCE_CIR_DETECT:     begin low = correlate_end; high = run.d - 1; end
            default:            begin low = run.d; high = run.d + 20; end
          endcase
          case ($urandom_range(3))
            0:       x = low;
            1:       x = high;
            default: x = low + $urandom_range(int'(high - low));
          endcase
        end

        // The next_config configuration is written during the run and acts at the
        // start that follows the abort
        env.axi.set_burst(1);
        configure(next_config, 0);
        wait_writes();
        abort_item = abort(x);
        start_item = start(HCE_CIR_START_NOW, x + 1);
        wait_accepted(start_item);
        hit = (phases[index] == HCE_CIR_IDLE) ? HCE_CIR_IDLE
                                               : phase_at(abort_item.accept_k, accepted, run, first_config);
        phases_hit[hit]++;
        $display("abort planned at clock %0d in %s, accepted at %0d in %s, start at %0d",
                 x, hce_cir_phase_name(phases[index]), abort_item.accept_k, hce_cir_phase_name(hit),
                 start_item.accept_k);
        scoreboard.check(start_item.accept_k == abort_item.accept_k + 1,
                         "start in the clock after the abort");
        scoreboard.check(start_item.expected_resp == HCE_CIR_OKAY, "start after the abort accepted");
        env.adc.channel.kind = HCE_CIR_STIM_PREAMBLE;
        if (!env.adc.channel.randomize())
          $fatal(1, "channel could not be drawn");
        env.adc.channel.noise = 2;
        env.adc.channel.path_i[0] = env.adc.channel.path_i[0] / 8;
        env.adc.channel.path_q[0] = env.adc.channel.path_q[0] / 8;
        env.adc.channel.build(next_config);
        wait_done($sformatf("next_config run after an abort in %s", hce_cir_phase_name(hit)));
        env.axi.set_random(1, 80);
        read_out(next_config.period());
      end
      for (int phase = HCE_CIR_IDLE; phase <= HCE_CIR_DONE; phase++)
        scoreboard.check(phases_hit[phase] > 0,
                         $sformatf("an abort was accepted in %s", hce_cir_phase_name(phase)));
    endtask
  endclass

  // ==========================================================================
  // done_time: the clock of DONE against its formula, by polling STATE on
  // every clock
  // ==========================================================================
  class hce_cir_test_done_time extends hce_cir_run_test;
    function new(hce_cir_env env);
      super.new("done_time", env);
    endfunction

    virtual function longint clock_limit();
      return 400000;
    endfunction

    task body();
      int unsigned     shapes[$][4];
      hce_cir_config   value;
      hce_cir_run_t    run;
      hce_cir_axi_item item;
      bit [31:0]       fixed;
      longint          largest;
      int              failures;

      read_wait(HCE_CIR_DONE_FIXED, fixed);
      $display("DONE_FIXED reads %0d", fixed[15:0]);

      // K, S, W and the lane of the peak
      shapes = '{'{32, 16, 1023, 0}, '{32, 16, 1023, 1}, '{32, 16, 1023, 2}, '{32, 16, 1023, 3},
                 '{1, 16, 1, 0}, '{1, 16, 32, 3}, '{16, 1, 32, 1}, '{16, 1, 1, 2},
                 '{127, 1, 254, 1}, '{127, 1, 1, 3}, '{127, 4, 1016, 2}, '{127, 4, 1, 0},
                 '{64, 8, 1020, 3}, '{64, 8, 1021, 0}, '{64, 8, 1022, 1}, '{2, 16, 61, 2},
                 '{2, 16, 62, 3}, '{2, 16, 63, 0}, '{2, 16, 64, 1}};
      largest = 0;
      failures = 0;
      foreach (shapes[index])
        measure(shapes[index][0], shapes[index][1], shapes[index][2], shapes[index][3],
                fixed[15:0], largest, failures);
      $display("done time: largest T_DONE %0d clocks over %0d runs, %0d off the formula",
               largest, shapes.size(), failures);
      scoreboard.check(largest <= 2048, $sformatf("largest T_DONE %0d within 2,048", largest));
      scoreboard.check(failures == 0, "every DONE on the clock of the formula");
    endtask

    // The first clock of every phase, seen by the polls, against the clocks
    // the timeline gives for a start at time with N = 1. The polls begin
    // after the start, so the first one sees ARMED.
    function void check_phases(hce_cir_axi_item polls[$], hce_cir_config value, longint accepted,
                               longint t_done);
      longint first[6];
      longint expected[6];
      longint m_last;
      for (int phase = 0; phase < 6; phase++)
        first[phase] = -1;
      foreach (polls[index])
        if (polls[index].rdata[2:0] < 6 && first[polls[index].rdata[2:0]] < 0)
          first[polls[index].rdata[2:0]] = polls[index].accept_k;
      m_last = value.start_time / 4 + value.period() / 4 - 1;
      expected[HCE_CIR_ARMED] = (polls.size() > 0) ? polls[0].accept_k : accepted;
      expected[HCE_CIR_ACCUMULATE] = value.start_time / 4;
      expected[HCE_CIR_CORRELATE] = m_last + 1;
      expected[HCE_CIR_DETECT] = m_last + value.spacing * (2 * value.code_len - 1) - value.code_len + 139;
      expected[HCE_CIR_DONE] = m_last + t_done;
      for (int phase = HCE_CIR_ARMED; phase <= HCE_CIR_DONE; phase++)
        scoreboard.check(first[phase] == expected[phase],
                         $sformatf("%s first seen at clock %0d, timeline %0d", hce_cir_phase_name(phase),
                                   first[phase], expected[phase]));
    endfunction

    task measure(int unsigned k, int unsigned s, int unsigned w, int unsigned lane, int fixed,
                 inout longint largest, inout int failures);
      hce_cir_config   value;
      hce_cir_run_t    run;
      hce_cir_axi_item item;
      hce_cir_axi_item polls[$];
      longint          d_seen;
      longint          expected;
      longint          t_done;
      longint          limit;
      int              next;
      int              found;
      int              position;

      value = sized(k, s, 1);
      value.search = w;
      value.noise_factor = 0;
      value.peak_factor = $urandom_range(128, 16);
      for (int i = 0; i < 127; i++)
        value.set_code(i, ($urandom_range(3) == 0) ? -1 : 1);
      value.start_time = 4 * (now() + 100);
      position = 4 * $urandom_range(value.period() / 4 - 1) + lane;
      env.adc.channel.set_single(value, int'((value.start_time + position) % value.period()),
                                 1500, -700, 3);
      env.adc.channel.noise = 3;
      env.adc.channel.build(value);
      cfg = value;
      env.axi.set_burst(1);
      configure(value, 1);
      wait_writes();

      item = start(HCE_CIR_START_AT_TIME);
      wait_accepted(item);
      run = model_run();
      scoreboard.check(item.expected_resp == HCE_CIR_OKAY && run.valid, "DONE time run accepted");
      limit = now() + 3000 + value.period();
      next = 0;
      found = -1;
      while (found < 0 && now() < limit) begin
        while (env.axi.read_queue.size() < 4)
          polls.push_back(read(HCE_CIR_STATE));
        @(env.stepped);
        while (next < polls.size() && polls[next].done) begin
          if (polls[next].rdata[2:0] == HCE_CIR_DONE) begin
            found = next;
            break;
          end
          next++;
        end
      end
      foreach (polls[index])
        wait_item(polls[index]);
      run = model_run();
      if (found < 0) begin
        scoreboard.check(0, $sformatf("DONE time K %0d S %0d W %0d: no DONE seen", k, s, w));
        failures++;
        return;
      end
      d_seen = polls[found].accept_k;
      scoreboard.check(found > 0 && polls[found - 1].accept_k == d_seen - 1,
                       "STATE polled in the clock before DONE");
      t_done = d_seen - run.m_last;
      expected = 3 * k * s - s - k + (w + 4) / 4 + fixed;
      check_phases(polls, value, item.accept_k, expected);
      $display("done time: K %3d S %2d W %4d peak lane %0d: m_last %0d, DONE seen at %0d, model %0d, T_DONE %0d, formula %0d",
               k, s, w, lane, run.m_last, d_seen, run.d, t_done, expected);
      if (t_done != expected || run.d != d_seen) begin
        failures++;
        $error("DONE time K %0d S %0d W %0d: T_DONE %0d, formula %0d, model DONE at %0d",
               k, s, w, t_done, expected, run.d);
      end
      if (t_done > largest)
        largest = t_done;
      env.axi.set_burst(0);
      env.axi.set_random(0, 100);
      read_out(value.period());
      scoreboard.check(last_peak % 4 == lane, $sformatf("peak in lane %0d, PEAK_INDEX %0d", lane,
                                                        last_peak));
    endtask
  endclass

  // ==========================================================================
  // search_limit: W at min(1,023, P / 2) runs, one above is refused, and a
  // path near a whole period
  // ==========================================================================
  class hce_cir_test_search_limit extends hce_cir_run_test;
    function new(hce_cir_env env);
      super.new("search_limit", env);
    endfunction

    virtual function longint clock_limit();
      return 100000;
    endfunction

    task body();
      int unsigned     shapes[$][2];
      hce_cir_config   value;
      hce_cir_axi_item item;
      hce_cir_run_t    run;
      bit              okay;
      int              tau;

      shapes = '{'{127, 2}, '{64, 8}, '{16, 1}, '{5, 16}};
      env.axi.set_random(1, 80);
      foreach (shapes[index]) begin
        value = sized(shapes[index][0], shapes[index][1], 1);

        // Above the limit, then zero: both refused with CONFIG
        value.search = (value.period() / 2 < 1023) ? value.period() / 2 + 1 : 1024;
        cfg = value;
        configure(value, 0);
        item = start(HCE_CIR_START_NOW);
        wait_item(item);
        scoreboard.check(item.resp == 2'(HCE_CIR_SLVERR),
                         $sformatf("P %0d: W %0d refused", value.period(), value.search));
        value.search = (value.period() == 1016) ? 1015 : 0;
        void'(write(HCE_CIR_SEARCH, value.word(HCE_CIR_SEARCH)));
        item = start(HCE_CIR_START_NOW);
        wait_item(item);
        scoreboard.check(item.resp == 2'(HCE_CIR_SLVERR),
                         $sformatf("P %0d: W %0d refused", value.period(), value.search));
        void'(read(HCE_CIR_STATUS));
        void'(write(HCE_CIR_STATUS, 32'h1F));

        // At the limit, with a wide path just before a whole period. One
        // nonzero code entry leaves no correlation sidelobes ahead of it.
        value.search = value.search_limit();
        for (int i = 0; i < 127; i++)
          value.set_code(i, (i == 0) ? -1 : 0);
        value.peak_factor = 64;
        value.noise_factor = 0;
        wait_writes();
        value.start_time = 4 * (now() + 100);
        tau = value.period() - $urandom_range(20, 4);
        env.adc.channel.set_single(value, int'((value.start_time + tau) % value.period()), 1400, 500, 3);
        env.adc.channel.noise = 2;
        env.adc.channel.build(value);
        configure(value, 1);
        $display("search limit at clock %0d: %s, path at tau %0d", now(), value.describe(), tau);
        start_wait(HCE_CIR_START_AT_TIME, run, okay);
        scoreboard.check(okay, $sformatf("P %0d: W %0d accepted", value.period(), value.search));
        if (!okay)
          continue;
        wait_done("search at the limit");
        read_out(value.period());
        scoreboard.check(!last_result[2] && last_edge <= last_peak && last_peak - last_edge < 4,
                         $sformatf("edge %0d just before the peak %0d, not on its tail", last_edge,
                                   last_peak));
      end
    endtask
  endclass

  // ==========================================================================
  // scale: N, K and the input level spread the CIR over many scale shifts
  // ==========================================================================
  class hce_cir_test_scale extends hce_cir_run_test;
    function new(hce_cir_env env);
      super.new("scale", env);
    endfunction

    virtual function longint clock_limit();
      return 200000;
    endfunction

    task body();
      int unsigned   shapes[$][3];
      hce_cir_config value;
      hce_cir_run_t  run;
      int            scales[int];
      int            level;

      // K, S and N
      shapes = '{'{16, 1, 1}, '{16, 1, 5}, '{16, 1, 33}, '{16, 1, 260}, '{16, 1, 1500},
                 '{127, 1, 1}, '{127, 1, 9}, '{127, 1, 70}, '{32, 2, 20}, '{64, 1, 300}};
      shapes.shuffle();
      env.axi.set_random(1, 85);
      foreach (shapes[index]) begin
        value = sized(shapes[index][0], shapes[index][1], shapes[index][2]);
        draw_channel(value);
        level = $urandom_range(2047, 100);
        env.adc.channel.path_i[0] = ($urandom_range(1) == 1) ? level : -level;
        env.adc.channel.path_q[0] = int'($urandom_range(level)) - level / 2;
        env.adc.channel.build(value);
        run_once(value, random_mode(), $sformatf("scale, K %0d N %0d", value.code_len, value.symbols),
                 run);
        scales[last_scale] = 1;
      end
      $display("scale shifts seen: %0d distinct", scales.num());
      scoreboard.check(scales.num() >= 4, $sformatf("%0d distinct scale shifts", scales.num()));
    endtask
  endclass

  // ==========================================================================
  // Test selection
  // ==========================================================================
  function automatic hce_cir_test_base hce_cir_make_test(string name, hce_cir_env env);
    hce_cir_test_smoke          smoke;
    hce_cir_test_random_run     random_run;
    hce_cir_test_start_modes    start_modes;
    hce_cir_test_sizes          sizes;
    hce_cir_test_full_scale     full_scale;
    hce_cir_test_detect_corners detect_corners;
    hce_cir_test_abort_phases   abort_phases;
    hce_cir_test_done_time      done_time;
    hce_cir_test_search_limit   search_limit;
    hce_cir_test_scale          scale;
    case (name)
      "smoke": begin
        smoke = new(env);
        return smoke;
      end
      "random_run": begin
        random_run = new(env);
        return random_run;
      end
      "random_long": begin
        random_run = new(env, "random_long", 2, 131072);
        return random_run;
      end
      "start_modes": begin
        start_modes = new(env);
        return start_modes;
      end
      "sizes": begin
        sizes = new(env);
        return sizes;
      end
      "full_scale": begin
        full_scale = new(env, "full_scale", 1);
        return full_scale;
      end
      "full_scale_long": begin
        full_scale = new(env, "full_scale_long", 4096);
        return full_scale;
      end
      "detect_corners": begin
        detect_corners = new(env);
        return detect_corners;
      end
      "abort_phases": begin
        abort_phases = new(env);
        return abort_phases;
      end
      "done_time": begin
        done_time = new(env);
        return done_time;
      end
      "search_limit": begin
        search_limit = new(env);
        return search_limit;
      end
      "scale": begin
        scale = new(env);
        return scale;
      end
      default: return null;
    endcase
  endfunction

endpackage
