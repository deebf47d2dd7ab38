// ============================================================================
// hce_tests_path.sv  Signal path tests of the duplex top
// ============================================================================

`timescale 1ps/1ps

package hce_tests_path_pkg;

  import hce_tb_pkg::*;

  `include "hce_params.vh"
  `include "hce_record.vh"
  `include "hce_regmap.vh"

  localparam longint HCE_ONE_SAMPLE = 64'd1 << 40;

  // ==========================================================================
  // single_tap: one tap over a sweep of integer delays and fractions
  // ==========================================================================
  class hce_test_single_tap extends hce_test_base;
    function new(hce_env env);
      super.new("single_tap", env);
    endfunction

    task body();
      int            delays[$];
      int            fractions[$];
      int            tap;
      int            previous;
      longint        time_value;
      hce_tap_record record;
      bit [11:0]     mask;

      delays = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 15, 16, 17, 63, 64, 65, 127, 128, 255, 256,
                 511, 1000, 1023, 1500};
      fractions = '{0, 1, 'h4000, 'h8000, 'hC000, 'hFFFF, 'h7FFF, 'h8001};
      for (int extra = 0; extra < 4; extra++)
        delays.push_back($urandom_range(1500));
      tones_both();
      read_config();
      capture(1);
      clocks(80);
      previous = -1;
      foreach (delays[index]) begin
        tap = $urandom_range(11);
        record = fixed_tap(mu_delay(delays[index], fractions[index % fractions.size()]),
                           random_gain(4000, 12000), random_gain(0, 6000), $urandom);
        stage(tap, record);
        mask = 12'd1 << tap;
        if (previous >= 0 && previous != tap) begin
          stage(previous, disabled_tap());
          mask[previous] = 1'b1;
        end
        time_value = plan(64, $urandom_range(3));
        commit_ok(time_value, mask);
        ideal_window(time_value, time_value + 160,
                     $sformatf("tap %0d delay %0d mu 0x%04h", tap, delays[index],
                               fractions[index % fractions.size()]));
        env.dac.clear_capture();
        previous = tap;
      end
    endtask
  endclass

  // ==========================================================================
  // all_taps: twelve random taps
  // ==========================================================================
  class hce_test_all_taps extends hce_test_base;
    function new(hce_env env);
      super.new("all_taps", env);
    endfunction

    task body();
      hce_tap_record record;
      longint        time_value;
      bit [11:0]     mask;

      read_config();
      for (int round = 0; round < 8; round++) begin
        if (round % 3 == 0) begin
          if (!env.adc[0].stimulus.randomize())
            $fatal(1, "stimulus randomize failed");
          if (!env.adc[1].stimulus.randomize())
            $fatal(1, "stimulus randomize failed");
        end
        wait_applied();
        time_value = plan(64 + 12 * 20, $urandom_range(3));
        mask = (round == 0) ? 12'hFFF : 12'($urandom_range(12'hFFF, 1));
        for (int tap = 0; tap < 12; tap++) begin
          if (!mask[tap])
            continue;
          record = new();
          record.gain_limit = 2800;
          if (!record.randomize())
            $fatal(1, "record randomize failed");
          if (round == 0)
            record.load_all();
          record.load_offset = $urandom_range(1);
          if (record.load_gain) begin
            record.step_i = track[tap].ramp_step(time_value, 0, record.gain_i, record.ramp);
            record.step_q = track[tap].ramp_step(time_value, 1, record.gain_q, record.ramp);
          end
          stage(tap, record);
        end
        time_value = ensure_lead(time_value);
        commit_ok(time_value, mask);
        clocks($urandom_range(400, 60));
      end
      until_output(4 * now());
    endtask
  endclass

  // ==========================================================================
  // carry: integer delay changing between given lanes
  // ==========================================================================
  // Lane 4 stands for lane 0 of the next clock. With rate R and commit lane
  // j, the fraction of the loaded delay is chosen so that the integer part
  // changes between lanes b - 1 and b, c clocks after the commit clock.
  class hce_test_carry extends hce_test_base;
    function new(hce_env env);
      super.new("carry", env);
    endfunction

    function hce_tap_record carry_tap(int boundary, int clocks_later, bit falling, int lane);
      hce_tap_record record;
      longint        rate;
      longint        steps;
      longint        fraction;
      longint        whole;
      rate = longint'($urandom_range(32'h7FFF_FFFF, 32'h4000_0000));
      steps = 4 * clocks_later + boundary - lane;
      whole = $urandom_range(1200, 16);
      if (!falling)
        fraction = HCE_ONE_SAMPLE - steps * rate + $urandom_range(int'(rate) - 1);
      else
        fraction = (steps - 1) * rate + $urandom_range(int'(rate) - 1);
      record = fixed_tap((whole << 40) + fraction, random_gain(1000, 2000), random_gain(0, 1000),
                         $urandom);
      record.rate = falling ? int'(-rate) : int'(rate);
      return record;
    endfunction

    task body();
      hce_tap_record record;
      longint        time_value;
      int            lane;
      int            later;
      int            boundary;

      tones_both();
      read_config();
      capture(1);
      clocks(320);
      for (int round = 0; round < 6; round++) begin
        lane = (round < 2) ? 0 : $urandom_range(3);
        later = (round < 2) ? 0 : $urandom_range(20);
        time_value = plan(64 + 8 * 20, lane);
        for (int tap = 0; tap < 12; tap++) begin
          boundary = tap - 4 * (round % 3) + 1;
          if (boundary >= 1 && boundary <= 4 && (boundary > lane || later > 0))
            stage(tap, carry_tap(boundary, later, round % 2, lane));
          else
            stage(tap, disabled_tap());
        end
        time_value = ensure_lead(time_value);
        commit_ok(time_value, 12'hFFF);
        ideal_window(time_value, time_value + 4 * (later + 40),
                     $sformatf("carry round %0d lane %0d", round, lane));
        env.dac.clear_capture();
      end
    endtask
  endclass

  // ==========================================================================
  // history_zero: delay beyond the written history gives zeros
  // ==========================================================================
  class hce_test_history_zero extends hce_test_base;
    function new(hce_env env);
      super.new("history_zero", env);
    endfunction

    task one_pass(int pass);
      hce_tap_record record;
      longint        time_value;
      longint        sample;
      int            whole;
      int            tap;
      int            zero_samples;
      int            nonzero_samples;
      int            bad;

      read_config();
      capture(1);
      whole = $urandom_range(1100, 500);
      tap = $urandom_range(11);
      record = fixed_tap(mu_delay(whole, $urandom_range(16'hFFFF)), 16384, 0);
      stage(tap, record);
      time_value = plan(64, $urandom_range(3));
      commit_ok(time_value, 12'd1 << tap);
      until_output(whole + 2 * window + 400);
      for (int port = 0; port < 2; port++) begin
        for (int index = 0; index < env.dac.captured[port].size(); index++) begin
          for (int lane = 0; lane < 4; lane++) begin
            sample = 4 * env.dac.captured[port][index].m + lane;
            if (sample < whole - window) begin
              zero_samples++;
              if (env.dac.captured[port][index].i[lane] != 0
                  || env.dac.captured[port][index].q[lane] != 0)
                bad++;
            end else if (sample > whole + window) begin
              if (env.dac.captured[port][index].i[lane] != 0)
                nonzero_samples++;
            end
          end
        end
      end
      $display("pass %0d: delay %0d, %0d samples before the history, %0d nonzero after",
               pass, whole, zero_samples, nonzero_samples);
      scoreboard.check(bad == 0, $sformatf("pass %0d: %0d samples read before the history are nonzero",
                                           pass, bad));
      scoreboard.check(zero_samples > 2 * (whole - window - 4 * env.latency),
                       $sformatf("pass %0d: samples before the history were seen", pass));
      scoreboard.check(nonzero_samples > 200, $sformatf("pass %0d: the tap passes the input", pass));
    endtask

    task body();
      if (!env.adc[0].stimulus.randomize_as(HCE_STIM_UNIFORM))
        $fatal(1, "stimulus randomize failed");
      if (!env.adc[1].stimulus.randomize_as(HCE_STIM_UNIFORM))
        $fatal(1, "stimulus randomize failed");
      one_pass(0);
      for (int pass = 1; pass < 3; pass++) begin
        clocks($urandom_range(800, 300));
        reset($urandom_range(6, 1));
        one_pass(pass);
      end
    endtask
  endclass

  // ==========================================================================
  // full_scale: twelve taps in phase, saturation and counters
  // ==========================================================================
  class hce_test_full_scale extends hce_test_base;
    function new(hce_env env);
      super.new("full_scale", env);
    endfunction

    // Saturated samples launched in clocks first to last
    function int saturated(int port, bit part, longint first, longint last);
      int count;
      int value;
      for (int index = 0; index < env.dac.captured[port].size(); index++) begin
        if (env.dac.captured[port][index].m + env.latency < first
            || env.dac.captured[port][index].m + env.latency > last)
          continue;
        for (int lane = 0; lane < 4; lane++) begin
          value = part ? env.dac.captured[port][index].q[lane] : env.dac.captured[port][index].i[lane];
          if (value == 32767 || value == -32768)
            count++;
        end
      end
      return count;
    endfunction

    // Build hooks: output 1 sits on the rails opposite to output 0, here
    // because its input is inverted. Samples within rail_margin() of the
    // first full window are not judged against the rails.
    virtual function void set_inputs();
      env.adc[0].stimulus.set_constant(2047, -2048);
      env.adc[1].stimulus.set_constant(-2048, 2047);
    endfunction

    virtual function void set_offsets(hce_tap_record record);
    endfunction

    virtual function int rail_margin();
      return 40;
    endfunction

    task body();
      hce_tap_record record;
      hce_axi_item   clear_item[2];
      hce_axi_item   count_items[4];
      int            port;
      longint        time_value;
      longint        sample;
      bit [31:0]     status;
      int            wrapped;
      int            value_i;
      int            value_q;
      int            lower;
      int            upper;
      int            count;

      read_config();
      set_inputs();
      capture(1);
      clocks(40);
      for (int tap = 0; tap < 12; tap++) begin
        record = fixed_tap(mu_delay(20, 0, 0), 16384, 0);
        set_offsets(record);
        stage(tap, record);
      end
      time_value = plan(64, $urandom_range(3));
      commit_ok(time_value, 12'hFFF);
      until_output(time_value + 800);

      // Rails, never wrapped
      for (int port = 0; port < 2; port++) begin
        for (int index = 0; index < env.dac.captured[port].size(); index++) begin
          for (int lane = 0; lane < 4; lane++) begin
            sample = 4 * env.dac.captured[port][index].m + lane;
            if (sample < time_value + 4 * window + rail_margin())
              continue;
            value_i = (port == 0) ? 32767 : -32768;
            value_q = (port == 0) ? -32768 : 32767;
            if (env.dac.captured[port][index].i[lane] != value_i
                || env.dac.captured[port][index].q[lane] != value_q)
              wrapped++;
            count++;
          end
        end
      end
      scoreboard.check(count > 400 && wrapped == 0,
                       $sformatf("%0d of %0d saturated samples are off the rail", wrapped, count));
      read_data(HCE_REG_STATUS, status);
      scoreboard.check(status[HCE_ST_SAT], "STATUS.SAT set by saturation");

      // Counters against the saturated samples seen
      for (int port = 0; port < 2; port++)
        clear_item[port] = env.axi.push_write(hce_out_addr(port, HCE_OUT_SAT_CLEAR), 1);
      wait_item(clear_item[0]);
      wait_item(clear_item[1]);
      clocks($urandom_range(150, 60) + env.latency);
      for (int index = 0; index < 4; index++)
        read(hce_out_addr(index / 2, (index % 2) ? HCE_OUT_SAT_Q : HCE_OUT_SAT_I), count_items[index]);
      clocks(env.latency + 8);
      for (int index = 0; index < 4; index++) begin
        port = index / 2;
        lower = saturated(port, index % 2, clear_item[port].accept_k + 4, count_items[index].accept_k - 4);
        upper = saturated(port, index % 2, clear_item[port].accept_k, count_items[index].accept_k + 4);
        $display("output %0d SAT_%s %0d, seen between %0d and %0d", port, (index % 2) ? "Q" : "I",
                 count_items[index].rdata, lower, upper);
        scoreboard.check(count_items[index].rdata >= lower && count_items[index].rdata <= upper,
                         $sformatf("output %0d SAT_%s counts the saturated samples", port,
                                   (index % 2) ? "Q" : "I"));
      end

      // Offset binary on output 1, rails 65535 and 0
      write_ok(hce_out_addr(1, HCE_OUT_CTRL), 1);
      clocks(20);
      env.dac.clear_capture();
      clocks(40);
      count = 0;
      wrapped = 0;
      for (int index = 0; index < env.dac.captured[1].size(); index++) begin
        for (int lane = 0; lane < 4; lane++) begin
          count++;
          if (env.dac.captured[1][index].i[lane] != 0
              || env.dac.captured[1][index].q[lane] != -1)
            wrapped++;
        end
      end
      scoreboard.check(count > 100 && wrapped == 0, "offset binary rails are 0x0000 and 0xFFFF");
      write_ok(hce_out_addr(1, HCE_OUT_CTRL), 0);

      // Full-scale patterns and a quieter attenuation on output 0
      for (int input_port = 0; input_port < 2; input_port++)
        if (!env.adc[input_port].stimulus.randomize_as(HCE_STIM_FULL_SCALE))
          $fatal(1, "stimulus randomize failed");
      clocks(200);
      write_ok(hce_out_addr(0, HCE_OUT_ATTEN), 16'h0A00);
      clocks(200);
      write_ok(HCE_REG_STATUS, 32'hFFFF_FFFF);
      read_data(HCE_REG_STATUS, status);
    endtask
  endclass

  // ==========================================================================
  // delay_ramp: continuous delay across integer boundaries
  // ==========================================================================
  class hce_test_delay_ramp extends hce_test_base;
    function new(hce_env env);
      super.new("delay_ramp", env);
    endfunction

    // A one-sample step in the delay of a slow tone shows as a second
    // difference near the first difference, far above the smooth bound.
    function void check_smooth(longint first, longint last, int frequency, int amplitude);
      real    omega;
      real    bound;
      real    second;
      int     previous[2][2];
      int     older[2][2];
      int     count;
      int     jumps;
      longint sample;
      int     value;
      omega = 6.283185307179586 * real'(frequency) / 1048576.0;
      bound = 3.0 * 16.0 * amplitude * omega * omega + 24.0;
      for (int port = 0; port < 2; port++) begin
        count = 0;
        jumps = 0;
        for (int index = 0; index < env.dac.captured[port].size(); index++) begin
          for (int lane = 0; lane < 4; lane++) begin
            sample = 4 * env.dac.captured[port][index].m + lane;
            if (sample < first || sample > last)
              continue;
            for (int part = 0; part < 2; part++) begin
              value = part ? env.dac.captured[port][index].q[lane] : env.dac.captured[port][index].i[lane];
              if (count >= 2) begin
                second = real'(value - 2 * previous[port][part] + older[port][part]);
                if (second > bound || second < -bound) begin
                  jumps++;
                  if (jumps <= 4)
                    $display("jump at output %0d sample %0d: second difference %0.1f, bound %0.1f",
                             port, sample, second, bound);
                end
              end
              older[port][part] = previous[port][part];
              previous[port][part] = value;
            end
            count++;
          end
        end
        scoreboard.check(count > 1000 && jumps == 0,
                         $sformatf("output %0d: %0d jumps in %0d samples of the ramped delay", port,
                                   jumps, count));
      end
    endfunction

    task body();
      hce_tap_record record;
      longint        time_value;
      longint        turn_time;
      int            frequency;
      int            amplitude;
      int            tap;

      read_config();
      frequency = $urandom_range(9000, 3000);
      amplitude = $urandom_range(1800, 1000);
      env.adc[0].stimulus.set_tone(frequency, amplitude);
      env.adc[1].stimulus.set_tone(-frequency, amplitude);
      stimulus_changed(0);
      stimulus_changed(1);
      capture(1);
      clocks(300);
      tap = $urandom_range(11);
      record = fixed_tap(mu_delay($urandom_range(900, 100), $urandom_range(16'hFFFF)), 12000, 4000,
                         $urandom);
      record.rate = ($urandom_range(1) == 1) ? 32'h7FFF_FFFF : 32'h8000_0000;
      stage(tap, record);
      time_value = plan(64, $urandom_range(3));
      commit_ok(time_value, 12'd1 << tap);

      // Reverse the rate only, the delay stays continuous
      until_clock(time_value / 4 + 700);
      record = new();
      record.clear();
      record.load_rate = 1;
      if (track[tap].rate > 0)
        record.rate = int'(-track[tap].rate + $urandom_range(4096));
      else
        record.rate = int'(32'h7FFF_FFFF - $urandom_range(4096));
      stage(tap, record);
      turn_time = plan(64, $urandom_range(3));
      commit_ok(turn_time, 12'd1 << tap);
      until_output(turn_time + 2800);
      check_smooth(time_value + 4 * window, turn_time + 2800, frequency, amplitude);
      check_ideal(settled(time_value), turn_time + 2800, HCE_TOLERANCE, "ramped delay");
    endtask
  endclass

  // ==========================================================================
  // doppler_gain: frequency offsets and gain ramps of length 0, 1 and long
  // ==========================================================================
  class hce_test_doppler_gain extends hce_test_base;
    function new(hce_env env);
      super.new("doppler_gain", env);
    endfunction

    function hce_tap_record ramp_tap(int tap, longint time_value, int target_i, int target_q,
                                     int length);
      hce_tap_record record;
      record = new();
      record.clear();
      record.load_gain = 1;
      record.gain_i = 16'(target_i);
      record.gain_q = 16'(target_q);
      record.ramp = 16'(length);
      record.step_i = track[tap].ramp_step(time_value, 0, target_i, length);
      record.step_q = track[tap].ramp_step(time_value, 1, target_q, length);
      return record;
    endfunction

    task body();
      hce_tap_record record;
      longint        time_value;
      longint        last_time;
      int            lengths[3];

      tones_both(200000);
      read_config();
      capture(1);
      clocks(200);

      // Three Doppler taps, gains loaded with N = 0
      for (int tap = 0; tap < 3; tap++) begin
        record = fixed_tap(mu_delay($urandom_range(300, 5), $urandom_range(16'hFFFF)),
                           random_gain(1000, 4000), random_gain(0, 3000), $urandom);
        record.freq = int'($urandom_range(32'h0400_0000)) - int'(32'h0200_0000);
        record.rate = int'($urandom_range(32'h0100_0000)) - int'(32'h0080_0000);
        stage(tap, record);
      end
      time_value = plan(64 + 40, $urandom_range(3));
      commit_ok(time_value, 12'h007);
      last_time = time_value;

      // Ramps of N = 0, 1 and long, each in turn on every tap
      for (int round = 0; round < 4; round++) begin
        lengths[0] = 0;
        lengths[1] = 1;
        lengths[2] = $urandom_range(3000, 200);
        wait_applied();
        time_value = plan(64 + 40, $urandom_range(3));
        for (int tap = 0; tap < 3; tap++) begin
          record = ramp_tap(tap, time_value, random_gain(500, 5000), random_gain(0, 4000),
                            lengths[(tap + round) % 3]);
          if (round == 3) begin
            record.load_freq = 1;
            record.freq = int'($urandom);
          end
          stage(tap, record);
        end
        time_value = ensure_lead(time_value);
        commit_ok(time_value, 12'h007);
        ideal_window(last_time, time_value - 1, $sformatf("Doppler round %0d", round));
        last_time = time_value;
        clocks($urandom_range(300, 100));
      end

      // A ramp cut short by a new gain load
      wait_applied();
      time_value = plan(64 + 40, $urandom_range(3));
      record = ramp_tap(1, time_value, 5000, -3000, 4000);
      stage(1, record);
      time_value = ensure_lead(time_value);
      commit_ok(time_value, 12'h002);
      last_time = time_value;
      wait_applied();
      time_value = plan(64 + 200, $urandom_range(3));
      record = ramp_tap(1, time_value, -2000, 1000, 700);
      stage(1, record);
      time_value = ensure_lead(time_value);
      commit_ok(time_value, 12'h002);
      ideal_window(last_time, time_value + 3000, "ramp restarted mid-way");
    endtask
  endclass

  // ==========================================================================
  // delay_jump: large delay loads up and down at every commit lane
  // ==========================================================================
  class hce_test_delay_jump extends hce_test_base;
    function new(hce_env env);
      super.new("delay_jump", env);
    endfunction

    virtual function longint clock_limit();
      return 60000;
    endfunction

    task body();
      hce_tap_record record;
      longint        time_value;
      longint        last_time;
      int            delays[8];
      int            taps[2];

      tones_both();
      read_config();
      delays = '{20, 8000, 3, 7000, 6, 8191, 100, 4096};
      taps[0] = $urandom_range(5);
      taps[1] = $urandom_range(11, 6);
      clocks(2080);
      capture(1);
      last_time = -1;
      for (int jump = 0; jump < 8; jump++) begin
        record = fixed_tap(mu_delay(delays[jump], $urandom_range(16'hFFFF)), 6000, 2000, 0);
        stage(taps[0], record);
        record = fixed_tap(mu_delay(delays[7 - jump], $urandom_range(16'hFFFF)), -3000, 5000,
                           32'h4000_0000);
        stage(taps[1], record);
        time_value = plan(64, jump % 4);
        commit_ok(time_value, (12'd1 << taps[0]) | (12'd1 << taps[1]));
        if (last_time >= 0)
          ideal_window(last_time, time_value - 1, $sformatf("before jump %0d", jump));
        env.dac.clear_capture();
        last_time = time_value;
        clocks($urandom_range(60, 20));
      end
      ideal_window(last_time, last_time + 400, "after the last jump");
    endtask
  endclass

  // ==========================================================================
  // partial: rate-only, frequency-only and gain-only commits in each lane
  // ==========================================================================
  class hce_test_partial extends hce_test_base;
    function new(hce_env env);
      super.new("partial", env);
    endfunction

    task body();
      hce_tap_record record;
      longint        time_value;
      longint        last_time;
      int            kind;

      tones_both(150000);
      read_config();
      capture(1);
      clocks(300);
      for (int tap = 0; tap < 3; tap++) begin
        record = fixed_tap(mu_delay($urandom_range(700, 200), $urandom_range(16'hFFFF)),
                           random_gain(2000, 5000), random_gain(0, 2000), $urandom);
        record.rate = int'($urandom_range(32'h0FFF_FFFF)) - int'(32'h0800_0000);
        record.freq = int'($urandom_range(32'h00FF_FFFF)) - int'(32'h0080_0000);
        stage(tap, record);
      end
      time_value = plan(64, 0);
      commit_ok(time_value, 12'h007);
      last_time = time_value;
      for (int step = 0; step < 12; step++) begin
        kind = step / 4;
        time_value = plan(64 + 20, step % 4);
        record = new();
        record.clear();
        case (kind)
          0: begin
            record.load_rate = 1;
            record.rate = int'($urandom);
          end
          1: begin
            record.load_freq = 1;
            record.freq = int'($urandom);
          end
          default: begin
            record.load_gain = 1;
            record.gain_i = 16'(random_gain(500, 5000));
            record.gain_q = 16'(random_gain(0, 3000));
            record.ramp = 16'($urandom_range(2) == 0 ? 0 : $urandom_range(600, 1));
            record.step_i = track[step % 3].ramp_step(time_value, 0, record.gain_i, record.ramp);
            record.step_q = track[step % 3].ramp_step(time_value, 1, record.gain_q, record.ramp);
          end
        endcase
        stage(step % 3, record);
        time_value = ensure_lead(time_value);
        commit_ok(time_value, 12'd1 << (step % 3));
        ideal_window(last_time, time_value + 200,
                     $sformatf("%s-only commit at lane %0d",
                               (kind == 0) ? "rate" : (kind == 1) ? "frequency" : "gain",
                               time_value % 4));
        last_time = time_value;
        env.dac.clear_capture();
      end
    endtask
  endclass

  // ==========================================================================
  // clamp: delay held at both bounds
  // ==========================================================================
  class hce_test_clamp extends hce_test_base;
    function new(hce_env env);
      super.new("clamp", env);
    endfunction

    virtual function longint clock_limit();
      return 60000;
    endfunction

    task expect_clamp(int tap, bit expected, string what);
      bit [31:0] value;
      bit [31:0] status;
      read_data(HCE_REG_CLAMP, value);
      read_data(HCE_REG_STATUS, status);
      scoreboard.check(value[tap] == expected,
                       $sformatf("%s: CLAMP bit %0d is %0d", what, tap, value[tap]));
      if (expected)
        scoreboard.check(status[HCE_ST_CLAMP], $sformatf("%s: STATUS.CLAMP set", what));
    endtask

    task body();
      hce_tap_record record;
      longint        time_value;
      longint        slow_time;
      bit [31:0]     value;

      tones_both(200000);
      read_config();

      // Low bound: from 4,000, load 0 with rate -2^31 at lane 0
      record = fixed_tap(mu_delay(4000, 0, 0), 6000, 0);
      stage(4, record);
      time_value = plan(64, 0);
      commit_ok(time_value, 12'h010);
      clocks(1100);
      expect_clamp(4, 0, "delay 4,000");
      record = new();
      record.clear();
      record.load_delay = 1;
      record.load_rate = 1;
      record.rate = 32'h8000_0000;
      stage(4, record);
      time_value = plan(64, 0);
      commit_ok(time_value, 12'h010);
      capture(1);
      until_clock(time_value / 4 + 12);
      expect_clamp(4, 1, "delay 0 with rate -2^31");
      write_ok(HCE_REG_CLAMP, 32'h0000_0010);
      write_ok(HCE_REG_STATUS, 32'd1 << HCE_ST_CLAMP);
      clocks(12);
      expect_clamp(4, 1, "held at 0 after the clear");
      ideal_window(time_value, time_value + 600, "held at delay 0");

      // Slow approach to 0
      record = fixed_tap(mu_delay(2, $urandom_range(16'hFFFF)), 3000, 3000);
      record.rate = 32'h8000_0000 + $urandom_range(1000);
      stage(6, record);
      slow_time = plan(64, $urandom_range(3));
      commit_ok(slow_time, 12'h040);
      write_ok(HCE_REG_CLAMP, 32'h0000_0040);
      until_clock(slow_time / 4 + 100);
      expect_clamp(6, 0, "rate -2^31 from delay 2, before 0");
      until_clock(slow_time / 4 + 400);
      expect_clamp(6, 1, "rate -2^31 from delay 2, after 0");

      // High bound: full history, then DMAX with the largest rate
      until_clock(2100);
      env.dac.clear_capture();
      record = fixed_tap(HCE_DMAX - longint'($urandom_range(1 << 30)), 5000, -1000);
      record.rate = 32'h7FFF_FFFF;
      stage(7, record);
      time_value = plan(64, $urandom_range(3));
      commit_ok(time_value, 12'h080);
      until_clock(time_value / 4 + 12);
      expect_clamp(7, 1, "DMAX with rate 2^31 - 1");
      ideal_window(time_value, time_value + 600, "held at DMAX");

      // Release both bounds
      record = new();
      record.clear();
      record.load_rate = 1;
      stage(4, record);
      stage(6, record);
      stage(7, record);
      time_value = plan(64, $urandom_range(3));
      commit_ok(time_value, 12'h0D0);
      until_clock(time_value / 4 + 12);
      write_ok(HCE_REG_CLAMP, 32'h0000_0FFF);
      clocks(20);
      read_data(HCE_REG_CLAMP, value);
      scoreboard.check(value[11:0] == 0, "CLAMP stays clear once the rates are zero");
    endtask
  endclass

  // ==========================================================================
  // max_delay: taps at 8,191 + 65,535/65,536 with a full history
  // ==========================================================================
  class hce_test_max_delay extends hce_test_base;
    function new(hce_env env);
      super.new("max_delay", env);
    endfunction

    virtual function longint clock_limit();
      return 60000;
    endfunction

    task body();
      hce_tap_record record;
      longint        time_value;

      tones_both();
      read_config();
      for (int tap = 0; tap < 4; tap++) begin
        record = fixed_tap(mu_delay(8191, 16'hFFFF, 0), random_gain(800, 1500),
                           random_gain(0, 800), $urandom);
        stage(tap, record);
      end
      record = fixed_tap(HCE_DMAX, 2000, 0);
      stage(4, record);
      record = fixed_tap(mu_delay(8191, 0, 0), 1500, 800);
      stage(5, record);
      record = fixed_tap(mu_delay(8190, 16'h8000, 0), -1500, 0);
      stage(6, record);
      time_value = plan(64, $urandom_range(3));
      commit_ok(time_value, 12'h07F);
      capture(1);
      until_clock(2080);
      ideal_window(8200, 8200 + 1600, "full history at the largest delays");
    endtask
  endclass

  // ==========================================================================
  // latency: impulse through the path, measured without the model
  // ==========================================================================
  class hce_test_latency extends hce_test_base;
    function new(hce_env env);
      super.new("latency", env);
    endfunction

    // Clock at which the impulse peak was seen, from the captured words
    function void find_peak(int port, bit offset_binary, output longint clock, output int lane,
                            output int peak);
      int value;
      int magnitude;
      peak = -1;
      clock = -1;
      lane = -1;
      for (int index = 0; index < env.dac.captured[port].size(); index++) begin
        for (int l = 0; l < 4; l++) begin
          value = env.dac.captured[port][index].i[l];
          if (offset_binary)
            value = (value & 'hFFFF) - 32768;
          magnitude = (value < 0) ? -value : value;
          value = env.dac.captured[port][index].q[l];
          if (offset_binary)
            value = (value & 'hFFFF) - 32768;
          if (value < 0)
            value = -value;
          if (value > magnitude)
            magnitude = value;
          if (magnitude > peak) begin
            peak = magnitude;
            clock = env.dac.captured[port][index].m + env.latency + 1;
            lane = l;
          end
        end
      end
    endfunction

    task body();
      hce_tap_record record;
      longint        time_value;
      longint        impulse;
      longint        clock;
      longint        position;
      bit [31:0]     latency_value;
      int            lane;
      int            peak;
      int            measured;
      int            first_measure;
      int            delay;
      bit            offset_binary;
      int            attenuation_value;

      read_config();
      read_data(HCE_REG_LATENCY, latency_value);
      scoreboard.check(latency_value[7:0] <= 64, $sformatf("LATENCY %0d is at most 64", latency_value[7:0]));
      scoreboard.check(latency_value[7:0] == 34, $sformatf("LATENCY %0d is 34 in this release",
                                                      latency_value[7:0]));
      first_measure = -1;
      for (int config_index = 0; config_index < 6; config_index++) begin
        delay = (config_index == 0) ? 0 : (config_index == 5) ? 1000 : $urandom_range(64);
        offset_binary = (config_index == 2 || config_index == 4);
        attenuation_value = (config_index == 3) ? 16'h4000 : (config_index == 4) ? 16'hFFFF
                                                                               : 16'h8000;
        env.adc[0].stimulus.kind = HCE_STIM_ZERO;
        env.adc[1].stimulus.kind = HCE_STIM_ZERO;
        write_ok(hce_out_addr(0, HCE_OUT_CTRL), offset_binary);
        write_ok(hce_out_addr(1, HCE_OUT_CTRL), offset_binary);
        write_ok(hce_out_addr(0, HCE_OUT_ATTEN), attenuation_value);
        write_ok(hce_out_addr(1, HCE_OUT_ATTEN), attenuation_value);
        record = fixed_tap(mu_delay(delay, 0, 0), (config_index == 3) ? -12000 : 8000, 0,
                           (config_index == 1) ? 32'h4000_0000 : 32'h0);
        stage(config_index % 12, record);
        if (config_index > 0)
          stage((config_index - 1) % 12, disabled_tap());
        // The impulse of the previous configuration must be older than the
        // new delay at the commit, or the new tap plays it again
        time_value = plan(64, 0);
        if (time_value <= impulse + delay + 16)
          time_value = 4 * ((impulse + delay + 16) / 4 + 1);
        commit_ok(time_value, 12'h3F);
        until_clock(time_value / 4 + 20);
        impulse = 4 * (now() + 20) + $urandom_range(3);
        env.adc[0].stimulus.set_impulse(impulse, 1800, 0);
        env.adc[1].stimulus.set_impulse(impulse + 1, -1800, 0);
        capture(1);
        // The wait covers the longest delay of the run, 1000 samples, so that
        // this impulse cannot reach the capture of a later configuration.
        until_clock(impulse / 4 + 1000 / 4 + 2 * env.latency + 20);
        capture(0);
        for (int port = 0; port < 2; port++) begin
          find_peak(port, offset_binary, clock, lane, peak);
          position = impulse + port + delay;
          measured = int'(clock - 1 - position / 4);
          $display("config %0d output %0d: delay %0d, peak %0d at clock %0d lane %0d, L %0d",
                   config_index, port, delay, peak, clock, lane, measured);
          scoreboard.check(peak > 1000, $sformatf("config %0d output %0d: impulse seen",
                                                  config_index, port));
          scoreboard.check(lane == position % 4,
                           $sformatf("config %0d output %0d: peak in lane %0d", config_index,
                                     port, lane));
          scoreboard.check(measured == int'(latency_value[7:0]),
                           $sformatf("config %0d output %0d: measured L %0d is LATENCY %0d",
                                     config_index, port, measured, latency_value[7:0]));
          if (first_measure < 0)
            first_measure = measured;
          scoreboard.check(measured == first_measure,
                           $sformatf("config %0d output %0d: L %0d as in the first configuration",
                                     config_index, port, measured));
        end
      end
      env.adc[0].stimulus.kind = HCE_STIM_ZERO;
      env.adc[1].stimulus.kind = HCE_STIM_ZERO;
    endtask
  endclass

  // ==========================================================================
  // phase_round: lane phases placed on the sine table rounding edge
  // ==========================================================================
  // A lane phase whose low 20 bits are 0x7FFFF or 0x80000 sits one LSB from
  // the edge of the 12-bit table rounding, so any one-LSB error in a lane's
  // phase sum changes the coefficient and shows at the DAC.
  class hce_test_phase_round extends hce_test_base;
    function new(hce_env env);
      super.new("phase_round", env);
    endfunction

    task body();
      hce_tap_record record;
      longint        time_value;
      bit [31:0]     edge_low;
      bit [31:0]     step;

      tones_both();
      read_config();
      capture(1);
      clocks(80);

      for (int round = 0; round < 8; round++) begin
        edge_low = (round % 2 == 0) ? 32'h0007_FFFF : 32'h0008_0000;
        step = (round < 2) ? 32'd0 : {$urandom_range(4095), 20'h00000};
        for (int tap = 0; tap < 4; tap++) begin
          record = fixed_tap(mu_delay($urandom_range(40, 2), $urandom_range(16'hFFFF)),
                             random_gain(6000, 12000), random_gain(0, 6000),
                             {$urandom_range(4095), 20'h00000} | edge_low);
          record.freq = int'(step);
          stage(tap, record);
        end
        wait_applied();
        time_value = plan(64 + 40, (round + 1) % 4);
        commit_ok(time_value, 12'h00F);
        clocks(200);
      end
      wait_applied();
      clocks(80);
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================
  function automatic hce_test_base hce_make_path_test(string name, hce_env env);
    hce_test_single_tap   single_tap;
    hce_test_all_taps     all_taps;
    hce_test_carry        carry;
    hce_test_history_zero history_zero;
    hce_test_full_scale   full_scale;
    hce_test_delay_ramp   delay_ramp;
    hce_test_doppler_gain doppler_gain;
    hce_test_delay_jump   delay_jump;
    hce_test_partial      partial;
    hce_test_clamp        clamp;
    hce_test_max_delay    max_delay;
    hce_test_latency      latency;
    hce_test_phase_round  phase_round;
    case (name)
      "single_tap": begin
        single_tap = new(env);
        return single_tap;
      end
      "all_taps": begin
        all_taps = new(env);
        return all_taps;
      end
      "carry": begin
        carry = new(env);
        return carry;
      end
      "history_zero": begin
        history_zero = new(env);
        return history_zero;
      end
      "full_scale": begin
        full_scale = new(env);
        return full_scale;
      end
      "delay_ramp": begin
        delay_ramp = new(env);
        return delay_ramp;
      end
      "doppler_gain": begin
        doppler_gain = new(env);
        return doppler_gain;
      end
      "delay_jump": begin
        delay_jump = new(env);
        return delay_jump;
      end
      "partial": begin
        partial = new(env);
        return partial;
      end
      "clamp": begin
        clamp = new(env);
        return clamp;
      end
      "max_delay": begin
        max_delay = new(env);
        return max_delay;
      end
      "latency": begin
        latency = new(env);
        return latency;
      end
      "phase_round": begin
        phase_round = new(env);
        return phase_round;
      end
      default: return null;
    endcase
  endfunction

endpackage
