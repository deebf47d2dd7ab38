// ============================================================================
// hce_tests_noise.sv  Noise source tests of the duplex top
// ============================================================================

`timescale 1ps/1ps

package hce_tests_noise_pkg;

  import hce_tb_pkg::*;

  `include "hce_params.vh"
  `include "hce_regmap.vh"

  localparam longint NOISE_START  = 499;
  localparam longint NOISE_LAG    = 502;
  localparam longint NOISE_CANCEL = 513;
  localparam longint NOISE_LEAD   = 20;
  localparam longint NOISE_CLOCKS = 131072;

  // Levels as NOISE_LEVEL words, mantissa * 2^(exponent - 12) LSB rms
  localparam bit [31:0] LEVEL_3    = 32'h0000_3000;
  localparam bit [31:0] LEVEL_300  = 32'h0006_4B00;
  localparam bit [31:0] LEVEL_4096 = 32'h000C_1000;
  localparam bit [31:0] LEVEL_6000 = 32'h000C_1770;

  typedef bit [31:0] hce_seed_t[4];

  // ==========================================================================
  // DAC statistics
  // ==========================================================================
  // Words of output clocks first to last, taken from the monitor capture
  class hce_noise_meter;
    hce_env        env;
    longint        first;
    longint        last;
    real           energy[2];
    longint        values[2];
    longint        nonzero[2];
    longint        early_nonzero[2];
    longint        rails[2];
    longint        words[2];
    longint        keep_clock;
    hce_dac_word_t kept[2];
    bit            kept_valid[2];

    function new(hce_env env);
      this.env = env;
      keep_clock = -1;
    endfunction

    function void window(longint first_clock, longint last_clock);
      first = first_clock;
      last = last_clock;
      for (int port = 0; port < 2; port++) begin
        energy[port] = 0.0;
        values[port] = 0;
        nonzero[port] = 0;
        early_nonzero[port] = 0;
        rails[port] = 0;
        words[port] = 0;
      end
    endfunction

    function void take();
      hce_dac_word_t word;
      int            code;
      for (int port = 0; port < 2; port++) begin
        while (env.dac.captured[port].size() > 0) begin
          word = env.dac.captured[port].pop_front();
          if (word.m == keep_clock) begin
            kept[port] = word;
            kept_valid[port] = 1;
          end
          if (word.m < first)
            for (int lane = 0; lane < 4; lane++)
              if (word.i[lane] != 0 || word.q[lane] != 0)
                early_nonzero[port]++;
          if (word.m < first || word.m > last)
            continue;
          words[port]++;
          for (int lane = 0; lane < 8; lane++) begin
            code = (lane < 4) ? word.i[lane] : word.q[lane - 4];
            energy[port] += real'(code) * real'(code);
            values[port]++;
            if (code != 0)
              nonzero[port]++;
            if (code == 32767 || code == -32768)
              rails[port]++;
          end
        end
      end
    endfunction

    function real power(int port);
      return (values[port] == 0) ? 0.0 : energy[port] / real'(values[port]);
    endfunction
  endclass

  // ==========================================================================
  // Shared steps
  // ==========================================================================
  virtual class hce_noise_test extends hce_test_base;
    hce_noise_meter meter;
    int unsigned    boundary_delay;

    function new(string name, hce_env env);
      super.new(name, env);
      meter = new(env);
    endfunction

    task start_meter();
      capture(1);
      fork
        forever begin
          @(env.stepped);
          meter.take();
        end
      join_none
    endtask

    // Write accepted as close as the bus allows to clock target_k, or at
    // once when target_k has passed. The master needs two clocks from the
    // request to the first valid edge, and boundary_delay holds the extra
    // clocks the block took last time.
    task write_at(longint target_k, bit [14:0] addr, bit [31:0] data, output hce_axi_item item);
      longint push_k;
      until_clock(target_k - 2 - boundary_delay);
      push_k = now();
      item = env.axi.push_write(addr, data, 4'hF, 1);
      wait_item(item);
      if (!item.abandoned && item.accept_k >= push_k + 2)
        boundary_delay = item.accept_k - push_k - 2;
      scoreboard.check(!item.abandoned && item.resp == 2'(HCE_RESP_OKAY),
                       $sformatf("write 0x%08h to 0x%04h gives OKAY", data, addr));
    endtask

    task set_level(int port, bit [31:0] level, output longint accepted);
      hce_axi_item item;
      write(hce_out_addr(port, HCE_OUT_NOISE_LEVEL), level, item);
      scoreboard.check(item.resp == 2'(HCE_RESP_OKAY),
                       $sformatf("NOISE_LEVEL 0x%05h on output %0d accepted", level, port));
      accepted = item.accept_k;
      $display("output %0d level 0x%05h accepted at clock %0d, output clocks %0d on", port, level,
               accepted, accepted - NOISE_LEAD);
    endtask

    task write_seed(int port, hce_seed_t seed);
      for (int word = 0; word < 4; word++)
        write_ok(hce_out_addr(port, 6'(HCE_OUT_SEED0 + 4 * word)), seed[word]);
    endtask

    task reseed_at(int port, longint target_k, output longint accepted);
      hce_axi_item item;
      write_at(target_k, hce_out_addr(port, HCE_OUT_NOISE_CTRL), 1, item);
      accepted = item.accept_k;
      $display("output %0d reseed accepted at clock %0d, new sequence from output clock %0d", port,
               accepted, accepted + NOISE_LAG);
    endtask

    // Reset values of the seed registers, the first 256 bits of pi
    task check_seed_reset();
      hce_seed_t   expected[2];
      hce_axi_item item;
      expected[0] = '{32'h243F_6A88, 32'h85A3_08D3, 32'h1319_8A2E, 32'h0370_7344};
      expected[1] = '{32'hA409_3822, 32'h299F_31D0, 32'h082E_FA98, 32'hEC4E_6C89};
      for (int port = 0; port < 2; port++)
        for (int word = 0; word < 4; word++) begin
          read(hce_out_addr(port, 6'(HCE_OUT_SEED0 + 4 * word)), item);
          scoreboard.check(item.resp == 2'(HCE_RESP_OKAY) && item.rdata == expected[port][word],
                           $sformatf("output %0d SEED%0d reads 0x%08h, reset value 0x%08h", port,
                                     word, item.rdata, expected[port][word]));
        end
    endtask

    // Until output clock m has been compared and measured. The meter is
    // emptied here as well, because its own process may run after this one
    // in the same step.
    task until_output_clock(longint m);
      until_clock(m + env.latency + 2);
      meter.take();
    endtask
  endclass

  // ==========================================================================
  // noise_bits: 2^20 samples of each output against the model
  // ==========================================================================
  // Taps stay disabled until the last step, so the DAC codes are noise alone.
  // The scoreboard compares every code with the model bit for bit.
  class hce_test_noise_bits extends hce_noise_test;
    function new(hce_env env);
      super.new("noise_bits", env);
    endfunction

    virtual function longint clock_limit();
      return 150000 + 4 * NOISE_CANCEL;
    endfunction

    // Output clock 499, both outputs at level 300.0, from an independent
    // evaluation of the sequence from the reset seeds
    function void check_first_word();
      int expected_i[2][4];
      int expected_q[2][4];
      expected_i[0] = '{371, 181, 167, 39};
      expected_q[0] = '{-198, 410, 77, -84};
      expected_i[1] = '{-124, -513, 91, 300};
      expected_q[1] = '{91, 21, -616, -532};
      for (int port = 0; port < 2; port++) begin
        scoreboard.check(meter.kept_valid[port], $sformatf("output %0d word 499 captured", port));
        for (int lane = 0; lane < 4; lane++)
          scoreboard.check(meter.kept[port].i[lane] == expected_i[port][lane]
                           && meter.kept[port].q[lane] == expected_q[port][lane],
                           $sformatf("output %0d clock 499 lane %0d is (%0d, %0d), expected (%0d, %0d)",
                                     port, lane, meter.kept[port].i[lane], meter.kept[port].q[lane],
                                     expected_i[port][lane], expected_q[port][lane]));
      end
    endfunction

    task body();
      hce_seed_t seed_a;
      hce_seed_t seed_b;
      longint    accepted;
      longint    first;
      longint    second;
      longint    last;

      seed_a = '{32'h0123_4567, 32'h89AB_CDEF, 32'hFEDC_BA98, 32'h7654_3210};
      seed_b = '{32'h0BAD_F00D, 32'h00C0_FFEE, 32'hFFFF_FFFF, 32'h8000_0001};

      check_seed_reset();
      start_meter();
      meter.keep_clock = NOISE_START;
      meter.window(NOISE_START, NOISE_START + NOISE_CLOCKS - 1);
      set_level(0, LEVEL_300, accepted);
      set_level(1, LEVEL_300, accepted);
      scoreboard.check(accepted - NOISE_LEAD <= NOISE_START,
                       "levels set before the first noise output clock");

      // Silent until output clock 499, then the reset sequence
      until_output_clock(NOISE_START);
      scoreboard.check(meter.early_nonzero[0] == 0 && meter.early_nonzero[1] == 0,
                       $sformatf("no noise before output clock 499 (%0d, %0d nonzero lanes)",
                                 meter.early_nonzero[0], meter.early_nonzero[1]));
      check_first_word();

      // 2^20 samples from the reset seed; output 1 changes level twice
      until_clock(40000);
      set_level(1, LEVEL_4096, accepted);
      until_clock(80000);
      set_level(1, LEVEL_3, accepted);
      until_output_clock(NOISE_START + NOISE_CLOCKS - 1);
      $display("noise_bits: %0d words of each output from the reset seed, %0d/%0d nonzero codes",
               meter.words[0], meter.nonzero[0], meter.nonzero[1]);
      scoreboard.check(meter.words[0] == NOISE_CLOCKS && meter.words[1] == NOISE_CLOCKS,
                       $sformatf("2^17 words of each output captured (%0d, %0d)", meter.words[0],
                                 meter.words[1]));
      scoreboard.check(scoreboard.dac_compared[0] >= NOISE_START + NOISE_CLOCKS
                       && scoreboard.dac_compared[1] >= NOISE_START + NOISE_CLOCKS
                       && scoreboard.dac_unanswered == 0,
                       $sformatf("every word up to the last noise word compared with the model (%0d, %0d)",
                                 scoreboard.dac_compared[0], scoreboard.dac_compared[1]));
      scoreboard.check(meter.nonzero[0] > 7 * meter.values[0] / 8 && meter.nonzero[1] > meter.values[1] / 4,
                       "noise present on both outputs");

      // Reseed of output 0, a seed write after it must not count
      write_seed(0, seed_a);
      reseed_at(0, now() + 4, first);
      write_seed(0, seed_b);

      // Output 1: the second reseed cancels the first at the window edge
      write_seed(1, seed_a);
      reseed_at(1, now() + 4, first);
      write_seed(1, seed_b);
      reseed_at(1, first + NOISE_CANCEL, second);
      scoreboard.check(second == first + NOISE_CANCEL,
                       $sformatf("cancelling reseed aimed at clock %0d, accepted at %0d",
                                 first + NOISE_CANCEL, second));

      // Output 0: one clock outside the window both take effect
      reseed_at(0, now() + 4, first);
      write_seed(0, seed_a);
      reseed_at(0, first + NOISE_CANCEL + 1, second);
      scoreboard.check(second == first + NOISE_CANCEL + 1,
                       $sformatf("second reseed aimed at clock %0d, accepted at %0d",
                                 first + NOISE_CANCEL + 1, second));
      set_level(0, LEVEL_6000, accepted);
      last = second + NOISE_LAG + 1000;
      meter.window(last - 999, last);
      until_output_clock(last);
      scoreboard.check(meter.nonzero[0] > 7 * meter.values[0] / 8 && meter.words[0] == 1000,
                       "noise after the reseeds");

      // A reseed before clock 510 cancels the start from reset
      reset($urandom_range(6, 2));
      set_level(0, LEVEL_300, accepted);
      set_level(1, LEVEL_300, accepted);
      reseed_at(0, 300, first);
      meter.window(NOISE_START, first + NOISE_LAG - 1);
      until_output_clock(first + NOISE_LAG - 1);
      scoreboard.check(meter.nonzero[0] == 0 && meter.nonzero[1] > 0,
                       $sformatf("reseed at clock %0d: output 0 silent until %0d (%0d nonzero), output 1 from 499",
                                 first, first + NOISE_LAG, meter.nonzero[0]));
      until_output_clock(first + NOISE_LAG + 200);

      // Noise on a signal through one tap and a reduced attenuation
      for (int port = 0; port < 2; port++) begin
        env.adc[port].stimulus.set_tone(123457 - 200000 * port, 1500);
        stimulus_changed(port);
      end
      write_ok(hce_out_addr(0, HCE_OUT_ATTEN), 32'h5A5A);
      write_ok(hce_out_addr(1, HCE_OUT_ATTEN), 32'h3001);
      stage(0, fixed_tap(mu_delay(7, 12345), 9000, -3000));
      commit_ok(plan(80, 2), 12'h001);
      last = now() + 2000;
      meter.window(last - 999, last);
      until_output_clock(last);
      for (int port = 0; port < 2; port++)
        scoreboard.check(meter.words[port] == 1000 && meter.power(port) > 16.0 * 300.0 * 300.0,
                         $sformatf("output %0d: signal and noise at the DAC, power %0.1f", port,
                                   meter.power(port)));
    endtask
  endclass

  // ==========================================================================
  // noise_power: delivered power against the programmed level
  // ==========================================================================
  // Every level is measured on both outputs from four seeds, the reset seeds
  // and three written ones, and the worst error of each level is reported.
  class hce_test_noise_power extends hce_noise_test;
    localparam int Seeds  = 4;
    localparam int Levels = 3;

    bit [31:0] levels[Levels];
    real       sigmas[Levels];
    longint    clocks[Levels];
    real       worst[Levels];
    string     worst_source[Levels];
    longint    start;

    function new(hce_env env);
      longint floor_clocks;
      super.new("noise_power", env);
      levels = '{LEVEL_3, LEVEL_300, LEVEL_6000};
      sigmas = '{3.0, 300.0, 6000.0};
      // The floor gets 2^20 values of each output, because the code rounding
      // alone adds 0.040 dB there. The coverage run shortens every window
      // with +NOISE_CLOCKS=<floor clocks> and keeps every check.
      if (!$value$plusargs("NOISE_CLOCKS=%d", floor_clocks))
        floor_clocks = NOISE_CLOCKS;
      clocks = '{floor_clocks, floor_clocks / 4, floor_clocks / 4};
      $display("noise_power: windows of %0d, %0d and %0d clocks", clocks[0], clocks[1], clocks[2]);
    endfunction

    virtual function longint clock_limit();
      return 8 * NOISE_CLOCKS;
    endfunction

    // Relative spread of a power estimate from n Gaussian values, sqrt(2 / n)
    function real spread_db(longint values);
      return 10.0 * $log10(1.0 + $sqrt(2.0 / real'(values)));
    endfunction

    function bit [31:0] seed_word(int seed, int port, int word);
      return 32'h9E37_79B9 * (8 * seed + 4 * port + word + 1);
    endfunction

    // Both outputs restart from seed number seed, and start holds the first
    // output clock of the later of the two new sequences
    task restart(int seed);
      hce_seed_t words;
      longint    accepted;
      start = 0;
      for (int port = 0; port < 2; port++) begin
        for (int word = 0; word < 4; word++)
          words[word] = seed_word(seed, port, word);
        write_seed(port, words);
        reseed_at(port, now() + 4, accepted);
        if (accepted + NOISE_LAG > start)
          start = accepted + NOISE_LAG;
      end
    endtask

    task measure(int seed, int index);
      longint    accepted;
      longint    first;
      real       target;
      real       error;
      real       magnitude;
      real       spread;
      bit [31:0] value;
      write_ok(hce_out_addr(0, HCE_OUT_SAT_CLEAR), 1);
      write_ok(hce_out_addr(1, HCE_OUT_SAT_CLEAR), 1);
      write_ok(HCE_REG_STATUS, 32'd1 << HCE_ST_SAT);
      set_level(0, levels[index], accepted);
      set_level(1, levels[index], accepted);
      first = accepted - NOISE_LEAD;
      if (first < start)
        first = start;
      meter.window(first, first + clocks[index] - 1);
      until_output_clock(first + clocks[index] - 1);
      target = sigmas[index] * sigmas[index];
      for (int port = 0; port < 2; port++) begin
        error = 10.0 * $log10(meter.power(port) / target);
        spread = spread_db(meter.values[port]);
        $display("noise_power: seed %0d output %0d level %0.1f: %0d values, power %0.4f, error %0.4f dB, spread %0.4f dB, %0d at the rails",
                 seed, port, sigmas[index], meter.values[port], meter.power(port), error, spread,
                 meter.rails[port]);
        magnitude = (error < 0.0) ? -error : error;
        if (magnitude > worst[index]) begin
          worst[index] = magnitude;
          worst_source[index] = $sformatf("error %0.4f dB, seed %0d output %0d, spread %0.4f dB",
                                          error, seed, port, spread);
        end
        scoreboard.check(meter.values[port] == 8 * clocks[index],
                         $sformatf("output %0d: %0d values measured", port, meter.values[port]));
        scoreboard.check(error < 0.1 && error > -0.1,
                         $sformatf("seed %0d output %0d level %0.1f: delivered power error %0.4f dB",
                                   seed, port, sigmas[index], error));
        scoreboard.check(meter.rails[port] == 0,
                         $sformatf("output %0d level %0.1f: %0d codes saturated", port,
                                   sigmas[index], meter.rails[port]));
        read_data(hce_out_addr(port, HCE_OUT_SAT_I), value);
        scoreboard.check(value == 0, $sformatf("output %0d SAT_I %0d", port, value));
        read_data(hce_out_addr(port, HCE_OUT_SAT_Q), value);
        scoreboard.check(value == 0, $sformatf("output %0d SAT_Q %0d", port, value));
      end
      read_data(HCE_REG_STATUS, value);
      scoreboard.check(value[HCE_ST_SAT] == 0, "STATUS SAT clear");
    endtask

    task body();
      hce_axi_item item;
      start_meter();

      // The old floor and levels just below 3.0 are refused
      write(hce_out_addr(0, HCE_OUT_NOISE_LEVEL), 32'h0000_2FFF, item);
      scoreboard.check(item.resp == 2'(HCE_RESP_SLVERR), "level 0x02FFF refused");
      write(hce_out_addr(1, HCE_OUT_NOISE_LEVEL), 32'h0001_17FF, item);
      scoreboard.check(item.resp == 2'(HCE_RESP_SLVERR), "level 0x117FF refused");
      write(hce_out_addr(1, HCE_OUT_NOISE_LEVEL), 32'h0000_2000, item);
      scoreboard.check(item.resp == 2'(HCE_RESP_SLVERR), "level 2.0 refused");
      write_ok(HCE_REG_STATUS, 32'd1 << HCE_ST_PROG_ERR);

      // Reset seeds first, then three written seeds
      start = NOISE_START;
      for (int index = 0; index < Levels; index++)
        worst[index] = -1.0;
      for (int seed = 0; seed < Seeds; seed++) begin
        if (seed > 0)
          restart(seed);
        for (int index = 0; index < Levels; index++)
          measure(seed, index);
      end

      for (int index = 0; index < Levels; index++)
        $display("noise_power: worst of %0d seeds at level %0.1f: %s", Seeds, sigmas[index],
                 worst_source[index]);
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================
  function automatic hce_test_base hce_make_noise_test(string name, hce_env env);
    hce_test_noise_bits  noise_bits;
    hce_test_noise_power noise_power;
    case (name)
      "noise_bits": begin
        noise_bits = new(env);
        return noise_bits;
      end
      "noise_power": begin
        noise_power = new(env);
        return noise_power;
      end
      default: return null;
    endcase
  endfunction

endpackage
