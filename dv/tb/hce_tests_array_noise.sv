// ============================================================================
// hce_tests_array_noise.sv  Noise source tests of the Array top
// ============================================================================

`timescale 1ps/1ps

package hce_tests_array_noise_pkg;

  import hce_tb_pkg::*;
  import hce_tests_noise_pkg::*;

  `include "hce_params.vh"

  // ==========================================================================
  // noise_bits: the duplex run, then noise over offset taps
  // ==========================================================================
  // Both outputs are reseeded and change level while one input reaches them
  // through a tap with its own delay and phase offset on each output. The
  // scoreboard still compares every code with the model bit for bit.
  class hce_test_array_noise_bits extends hce_test_noise_bits;
    function new(hce_env env);
      super.new(env);
    endfunction

    virtual function longint clock_limit();
      return super.clock_limit() + 10000;
    endfunction

    task offset_step();
      hce_tap_record record;
      hce_seed_t     seed;
      longint        accepted;
      longint        start;
      longint        last;

      // Second tap, 8.0 samples apart on the outputs and turned by 0.375
      record = fixed_tap(mu_delay(30, 23456), -7000, 5000, 32'h2468_ACE0);
      record.load_offset = 1;
      record.offset0 = 20'h0_0000;
      record.offset1 = 20'(HCE_OFFSET_MAX);
      record.poffset0 = 16'h2000;
      record.poffset1 = 16'h8000;
      stage(1, record);
      commit_ok(plan(80, 3), 12'h002);

      // New seeds on both outputs
      start = 0;
      for (int port = 0; port < 2; port++) begin
        for (int word = 0; word < 4; word++)
          seed[word] = 32'h6A09_E667 ^ (32'h0101_0101 * (4 * port + word + 1));
        write_seed(port, seed);
        reseed_at(port, now() + 4, accepted);
        if (accepted + NOISE_LAG > start)
          start = accepted + NOISE_LAG;
      end

      // Level change halfway through the window
      last = start + 1999;
      meter.window(start, last);
      until_clock(start + 1000);
      set_level(0, LEVEL_3, accepted);
      set_level(1, LEVEL_4096, accepted);
      until_output_clock(last);

      scoreboard.check(meter.words[0] == 2000 && meter.words[1] == 2000,
                       $sformatf("offset taps: 2000 words of each output (%0d, %0d)",
                                 meter.words[0], meter.words[1]));
      scoreboard.check(scoreboard.dac_compared[0] >= last + 1
                       && scoreboard.dac_compared[1] >= last + 1
                       && scoreboard.dac_unanswered == 0,
                       $sformatf("offset taps: every word compared with the model (%0d, %0d)",
                                 scoreboard.dac_compared[0], scoreboard.dac_compared[1]));
      scoreboard.check(meter.power(1) > 0.4 * 4096.0 * 4096.0,
                       $sformatf("offset taps: output 1 power %0.1f after the level change",
                                 meter.power(1)));
    endtask

    task body();
      super.body();
      offset_step();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================
  // noise_power runs as in the duplex build, because with no signal the two
  // builds deliver the same noise.
  function automatic hce_test_base hce_make_array_noise_test(string name, hce_env env);
    hce_test_array_noise_bits noise_bits;
    case (name)
      "noise_bits": begin
        noise_bits = new(env);
        return noise_bits;
      end
      default: return hce_make_noise_test(name, env);
    endcase
  endfunction

endpackage
