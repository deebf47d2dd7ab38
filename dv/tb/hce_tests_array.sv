// ============================================================================
// hce_tests_array.sv  Offset and relative phase tests of the Array top
// ============================================================================

`timescale 1ps/1ps

package hce_tests_array_pkg;

  import hce_tb_pkg::*;
  import hce_tests_path_pkg::*;

  `include "hce_params.vh"
  `include "hce_record.vh"
  `include "hce_regmap.vh"

  localparam real HCE_TWO_PI      = 6.283185307179586;
  localparam real HCE_SAMPLE_PS   = 1.0e6 / 1800.0;
  localparam real HCE_DELAY_UNIT  = 1099511627776.0;  // 2^40
  localparam real HCE_OFFSET_UNIT = 65536.0;

  typedef struct {
    longint since;
    int     delay[2];
    int     phase[2];
  } hce_offset_set_t;

  // ==========================================================================
  // Shared steps
  // ==========================================================================
  // Offsets are tracked per tap beside the base trajectories, and the ideal
  // output adds them per output.
  virtual class hce_array_test extends hce_test_base;
    hce_offset_set_t offset_history[12][$];

    function new(string name, hce_env env);
      super.new(name, env);
      forget_offsets();
    endfunction

    function void forget_offsets();
      hce_offset_set_t first;
      first.since = -(64'd1 << 40);
      first.delay = '{0, 0};
      first.phase = '{0, 0};
      for (int tap = 0; tap < 12; tap++) begin
        offset_history[tap].delete();
        offset_history[tap].push_back(first);
      end
    endfunction

    static function int taken(bit [19:0] value);
      return (value > HCE_OFFSET_MAX) ? int'(HCE_OFFSET_MAX) : int'(value);
    endfunction

    function hce_offset_set_t offsets_at(int tap, longint sample);
      for (int index = offset_history[tap].size() - 1; index > 0; index--)
        if (offset_history[tap][index].since <= sample)
          return offset_history[tap][index];
      return offset_history[tap][0];
    endfunction

    // A tap counts as applied when commit_ok moved its trajectory on
    task commit_offsets(longint time_value, bit [11:0] mask);
      hce_tap_track    earlier[12];
      hce_offset_set_t set;
      earlier = track;
      commit_ok(time_value, mask);
      for (int tap = 0; tap < 12; tap++) begin
        if (!mask[tap] || track[tap] == earlier[tap] || !staged_record[tap].load_offset)
          continue;
        set.since = time_value;
        set.delay[0] = taken(staged_record[tap].offset0);
        set.delay[1] = taken(staged_record[tap].offset1);
        set.phase[0] = staged_record[tap].poffset0;
        set.phase[1] = staged_record[tap].poffset1;
        offset_history[tap].push_back(set);
      end
    endtask

    function hce_tap_record offset_tap(longint delay, bit [19:0] offset0, bit [19:0] offset1,
                                       bit [15:0] poffset0, bit [15:0] poffset1,
                                       int gain_i, int gain_q, bit [31:0] phase);
      hce_tap_record record;
      record = fixed_tap(delay, gain_i, gain_q, phase);
      record.load_offset = 1;
      record.offset0 = offset0;
      record.offset1 = offset1;
      record.poffset0 = poffset0;
      record.poffset1 = poffset1;
      return record;
    endfunction

    // ------------------------------------------------------------------------
    // Ideal output with offsets
    // ------------------------------------------------------------------------
    // Delay of output port in 2^-40 samples, from the set in force at as_of
    function longint port_delay(int tap, int port, longint sample, longint as_of);
      return state_at(tap, as_of).delay_at(sample)
             + (longint'(offsets_at(tap, as_of).delay[port]) << 24);
    endfunction

    function void ideal_port(int port, longint sample, longint as_of, output real out_i,
                             output real out_q);
      hce_tap_track    state;
      hce_offset_set_t set;
      real             x_i;
      real             x_q;
      real             gain_i;
      real             gain_q;
      real             angle;
      real             c_i;
      real             c_q;
      real             scale;
      out_i = 0.0;
      out_q = 0.0;
      for (int tap = 0; tap < 12; tap++) begin
        state = state_at(tap, as_of);
        set = offsets_at(tap, as_of);
        if (!state.enable)
          continue;
        env.adc[0].stimulus.ideal(real'(sample)
                                  - real'(port_delay(tap, port, sample, as_of)) / HCE_DELAY_UNIT,
                                  x_i, x_q);
        angle = HCE_TWO_PI * (real'(state.phase_at(sample)) / 4294967296.0
                              + real'(set.phase[port]) / HCE_OFFSET_UNIT);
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

    function bit port_known(int port, longint sample, longint as_of);
      for (int tap = 0; tap < 12; tap++)
        if (state_at(tap, as_of).enable
            && sample - (port_delay(tap, port, sample, as_of) >>> 40) - window - 2
               < env.adc[0].since)
          return 0;
      return 1;
    endfunction

    // Earliest sample from 'from' on whose windows hold only the stimulus
    function longint port_settled(longint from);
      longint reach;
      longint result;
      result = from;
      for (int tap = 0; tap < 12; tap++) begin
        if (!state_at(tap, from).enable)
          continue;
        for (int port = 0; port < 2; port++) begin
          reach = env.adc[0].since + (port_delay(tap, port, from, from) >>> 40) + window + 4;
          if (reach > result)
            result = reach;
        end
      end
      return result;
    endfunction

    function bit captured_sample(int port, longint sample, output int value_i,
                                 output int value_q);
      longint m;
      longint index;
      m = sample >>> 2;
      value_i = 0;
      value_q = 0;
      if (env.dac.captured[port].size() == 0)
        return 0;
      index = m - env.dac.captured[port][0].m;
      if (index < 0 || index >= env.dac.captured[port].size()
          || env.dac.captured[port][index].m != m)
        return 0;
      value_i = env.dac.captured[port][index].i[sample & 3];
      value_q = env.dac.captured[port][index].q[sample & 3];
      return 1;
    endfunction

    // Relative rms error of both outputs against the tone through the taps
    function void check_ports(longint first, longint last, real tolerance, string what);
      real    error;
      real    signal;
      real    out_i;
      real    out_q;
      real    ratio;
      int     value_i;
      int     value_q;
      int     count;
      for (int port = 0; port < 2; port++) begin
        error = 0.0;
        signal = 0.0;
        count = 0;
        for (longint sample = first; sample <= last; sample++) begin
          if (!port_known(port, sample, sample) || !captured_sample(port, sample, value_i, value_q))
            continue;
          ideal_port(port, sample, sample, out_i, out_q);
          error += (value_i - out_i) ** 2 + (value_q - out_q) ** 2;
          signal += out_i ** 2 + out_q ** 2;
          count++;
        end
        if (count < (last - first + 1) / 2) begin
          scoreboard.check(0, $sformatf("%s: output %0d has %0d samples of %0d to %0d", what,
                                        port, count, first, last));
          continue;
        end
        ratio = $sqrt(error / count) / ($sqrt(signal / count) + 1.0e-9);
        $display("ideal %s output %0d samples %0d-%0d: rms %0.2f error %0.3f (ratio %0.5f)", what,
                 port, first, last, $sqrt(signal / count), $sqrt(error / count), ratio);
        scoreboard.check($sqrt(error / count) <= tolerance * $sqrt(signal / count) + 4.0,
                         $sformatf("%s: output %0d follows the ideal response with offsets (ratio %0.4f)",
                                   what, port, ratio));
      end
    endfunction

    task ports_window(longint first, longint last, string what, real tolerance = HCE_TOLERANCE);
      until_output(last);
      check_ports(port_settled(first), last, tolerance, what);
    endtask

    task expect_offset_words(int tap);
      bit [31:0] value;
      read_data(hce_stage_addr(tap, HCE_W_OFFSET0), value);
      scoreboard.check(value[31:20] == 0, $sformatf("tap %0d OFFSET0 0x%08h, reserved bits zero",
                                                    tap, value));
      read_data(hce_stage_addr(tap, HCE_W_OFFSET1), value);
      scoreboard.check(value[31:20] == 0, $sformatf("tap %0d OFFSET1 0x%08h, reserved bits zero",
                                                    tap, value));

      // POFFSET against the model only
      read_data(hce_stage_addr(tap, HCE_W_POFFSET), value);
    endtask
  endclass

  // ==========================================================================
  // offset_limits: offsets at 0, 8.0, above 8.0 and fractional
  // ==========================================================================
  class hce_test_offset_limits extends hce_array_test;
    function new(hce_env env);
      super.new("offset_limits", env);
    endfunction

    virtual function longint clock_limit();
      return 80000;
    endfunction

    // Rows of delay, O_0, O_1, Q_0 and Q_1, one tap each
    task round(longint delays[4], bit [19:0] offset0[4], bit [19:0] offset1[4],
               bit [15:0] poffset0[4], bit [15:0] poffset1[4], bit [31:0] phases[4],
               ref bit [11:0] previous, input string what);
      bit [11:0] mask;
      int        taps[$];
      int        tap;
      longint    time_value;
      while (taps.size() < 4) begin
        tap = $urandom_range(11);
        if (!(tap inside {taps}))
          taps.push_back(tap);
      end
      mask = previous;
      for (int row = 0; row < 4; row++) begin
        stage(taps[row], offset_tap(delays[row], offset0[row], offset1[row], poffset0[row],
                                    poffset1[row], random_gain(2000, 5000), random_gain(0, 2000),
                                    phases[row]));
        mask[taps[row]] = 1'b1;
      end
      for (int other = 0; other < 12; other++)
        if (previous[other] && !(other inside {taps}))
          stage(other, disabled_tap());
      for (int row = 0; row < 4; row++)
        expect_offset_words(taps[row]);
      wait_applied();
      time_value = plan(64 + 40, $urandom_range(3));
      commit_offsets(time_value, mask);
      ports_window(time_value, time_value + 800, what);
      env.dac.clear_capture();
      previous = '0;
      foreach (taps[row])
        previous[taps[row]] = 1'b1;
    endtask

    task body();
      longint     delays[4];
      bit [19:0]  offset0[4];
      bit [19:0]  offset1[4];
      bit [15:0]  poffset0[4];
      bit [15:0]  poffset1[4];
      bit [31:0]  phases[4];
      bit [11:0]  previous;

      tones_both(250000);
      read_config();
      capture(1);
      clocks(60);
      previous = '0;

      // Limits, a one-LSB offset and the largest value below 8.0
      foreach (delays[row])
        delays[row] = mu_delay($urandom_range(300, 4), $urandom_range(16'hFFFF));
      offset0 = '{20'h00000, 20'h80001, 20'h18000, 20'h7FFFF};
      offset1 = '{20'h80000, 20'hFFFFF, 20'h00001, 20'h0FFFF};
      poffset0 = '{16'h0000, 16'($urandom), 16'h8000, 16'hFFFF};
      poffset1 = '{16'h0000, 16'($urandom), 16'h4000, 16'h0001};
      foreach (phases[row])
        phases[row] = $urandom;
      round(delays, offset0, offset1, poffset0, poffset1, phases, previous, "offset limits");

      // Fraction carries into the integer delay, phases on the rounding edge.
      // With P[19:0] at 0x6FFFF and Q_o[3:0] at 1 the lane phase sits one
      // LSB below the 12-bit rounding edge, and with 0x70000 on it.
      delays[0] = mu_delay($urandom_range(200, 4), 16'hFFFF);
      delays[1] = mu_delay($urandom_range(200, 4), 16'h8000);
      delays[2] = mu_delay($urandom_range(200, 4), 16'hFFFF, 0) | 64'hFF_FFFF;
      delays[3] = mu_delay($urandom_range(200, 4), 16'h0001, 0);
      offset0 = '{20'h00001, 20'h08000, 20'h7FFFF, 20'h8FFFF};
      offset1 = '{20'h7FFFF, 20'h38000, 20'h00001, 20'h0FFFF};
      phases[0] = {12'($urandom), 20'h6FFFF};
      phases[1] = {12'($urandom), 20'h70000};
      phases[2] = {12'($urandom), 20'h6FFFF};
      phases[3] = {12'($urandom), 20'h70000};
      poffset0 = '{{12'($urandom), 4'h1}, {12'($urandom), 4'h1}, 16'h0000, {12'($urandom), 4'h1}};
      poffset1 = '{16'h0000, {12'($urandom), 4'h1}, {12'($urandom), 4'h1}, {12'($urandom), 4'h0}};
      round(delays, offset0, offset1, poffset0, poffset1, phases, previous, "fraction carries");

      // Random offsets over the whole field, half of them above 8.0
      for (int pass = 0; pass < 2; pass++) begin
        foreach (delays[row]) begin
          delays[row] = mu_delay($urandom_range(600, 2), $urandom_range(16'hFFFF));
          offset0[row] = 20'($urandom);
          offset1[row] = 20'($urandom);
          poffset0[row] = 16'($urandom);
          poffset1[row] = 16'($urandom);
          phases[row] = $urandom;
        end
        round(delays, offset0, offset1, poffset0, poffset1, phases, previous,
              $sformatf("random offsets %0d", pass));
      end

      // Largest delay plus the largest offset, once the history is full
      until_clock(2100);
      delays[0] = mu_delay(8191, 16'hFFFF);
      delays[1] = HCE_DMAX;
      delays[2] = mu_delay(8191, 16'h8000);
      delays[3] = mu_delay(8190, $urandom_range(16'hFFFF));
      offset0 = '{20'h80000, 20'h80000, 20'hFFFFF, 20'h00000};
      offset1 = '{20'hC0000, 20'h00000, 20'h78000, 20'h80000};
      foreach (phases[row]) begin
        phases[row] = $urandom;
        poffset0[row] = 16'($urandom);
        poffset1[row] = 16'($urandom);
      end
      round(delays, offset0, offset1, poffset0, poffset1, phases, previous,
            "largest delay and offset");
    endtask
  endclass

  // ==========================================================================
  // offset_commit: offset loads at commits in every lane
  // ==========================================================================
  // Around each commit T every output sample is compared with the ideal of
  // the old set and of the new one. Where the two differ by more than 400
  // LSB, samples before T must be nearer the old set and samples from T on
  // nearer the new one.
  class hce_test_offset_commit extends hce_array_test;
    localparam int  Span     = 16;
    localparam real Distinct = 400.0;

    int unsigned decided[4];
    int unsigned wrong;
    real         worst;

    function new(hce_env env);
      super.new("offset_commit", env);
    endfunction

    virtual function longint clock_limit();
      return 60000;
    endfunction

    function void check_switch(longint time_value, string what);
      real old_i;
      real old_q;
      real new_i;
      real new_q;
      real distance;
      real to_old;
      real to_new;
      int  value_i;
      int  value_q;
      int  count;
      int  bad;
      for (int port = 0; port < 2; port++) begin
        for (longint sample = time_value - Span; sample < time_value + Span; sample++) begin
          if (!port_known(port, sample, time_value - 1) || !port_known(port, sample, time_value)
              || !captured_sample(port, sample, value_i, value_q))
            continue;
          ideal_port(port, sample, time_value - 1, old_i, old_q);
          ideal_port(port, sample, time_value, new_i, new_q);
          distance = $sqrt((old_i - new_i) ** 2 + (old_q - new_q) ** 2);
          to_old = $sqrt((value_i - old_i) ** 2 + (value_q - old_q) ** 2);
          to_new = $sqrt((value_i - new_i) ** 2 + (value_q - new_q) ** 2);
          if (distance < Distinct)
            continue;
          count++;
          decided[time_value % 4]++;
          if ((sample < time_value) ? (to_old >= to_new) : (to_new >= to_old)) begin
            bad++;
            if (wrong + bad <= 8)
              $display("%s: output %0d sample %0d (T + %0d) is nearer the %s set, %0.1f against %0.1f",
                       what, port, sample, sample - time_value,
                       (sample < time_value) ? "new" : "old", (sample < time_value) ? to_new : to_old,
                       (sample < time_value) ? to_old : to_new);
          end
          if (((sample < time_value) ? to_old : to_new) / distance > worst)
            worst = ((sample < time_value) ? to_old : to_new) / distance;
        end
      end
      wrong += bad;
      $display("%s: %0d samples decided, %0d from the wrong set", what, count, bad);
      scoreboard.check(bad == 0, $sformatf("%s: %0d samples from the wrong set", what, bad));
      scoreboard.check(count >= 16, $sformatf("%s: %0d samples tell the sets apart", what, count));
    endfunction

    task body();
      hce_tap_record record;
      hce_offset_set_t set;
      longint        time_value;
      longint        last_time;
      bit [11:0]     mask;
      bit [11:0]     used;
      int            taps[4];
      int            lanes[$];
      int            kind;

      tones_both(150000);
      read_config();
      capture(1);
      clocks(100);
      taps = '{$urandom_range(2), $urandom_range(5, 3), $urandom_range(8, 6),
               $urandom_range(11, 9)};
      used = '0;
      foreach (taps[index]) begin
        record = offset_tap(mu_delay($urandom_range(300, 8), $urandom_range(16'hFFFF)),
                            20'($urandom_range(20'h80000)), 20'($urandom_range(20'h80000)),
                            16'($urandom), 16'($urandom), random_gain(3000, 6000),
                            random_gain(0, 3000), $urandom);
        record.rate = int'($urandom_range(32'h0010_0000)) - int'(32'h0008_0000);
        record.freq = int'($urandom_range(32'h0040_0000)) - int'(32'h0020_0000);
        stage(taps[index], record);
        used[taps[index]] = 1'b1;
      end
      time_value = plan(64 + 20, 0);
      commit_offsets(time_value, used);
      last_time = time_value;

      for (int pass = 0; pass < 3; pass++) begin
        lanes = '{0, 1, 2, 3};
        lanes.shuffle();
        foreach (lanes[step]) begin
          kind = $urandom_range(3);
          wait_applied();
          mask = '0;
          while (mask == 0)
            foreach (taps[index])
              if ($urandom_range(1) == 1)
                mask[taps[index]] = 1'b1;
          time_value = plan(64 + 40 + $urandom_range(20), lanes[step]);
          for (int tap = 0; tap < 12; tap++) begin
            if (!mask[tap])
              continue;
            set = offsets_at(tap, 4 * now() + 1000);
            record = new();
            record.clear();
            record.load_offset = (kind != 3);
            record.offset0 = 20'((set.delay[0] + $urandom_range(20'h60000, 20'h20000)) % 20'h80001);
            record.offset1 = 20'((set.delay[1] + $urandom_range(20'h60000, 20'h20000)) % 20'h80001);
            record.poffset0 = 16'(set.phase[0] + $urandom_range(16'hC000, 16'h4000));
            record.poffset1 = 16'(set.phase[1] + $urandom_range(16'hC000, 16'h4000));
            if (kind == 1 || kind == 3) begin
              record.load_phase = 1;
              record.phase = 32'(track[tap].phase_at(time_value)
                                 + $urandom_range(32'hB000_0000, 32'h5000_0000));
            end
            if (kind == 2) begin
              record.load_gain = 1;
              record.gain_i = 16'(random_gain(3000, 6000));
              record.gain_q = 16'(random_gain(0, 3000));
            end
            stage(tap, record);
          end
          time_value = ensure_lead(time_value);
          commit_offsets(time_value, mask);
          until_output(time_value + 4 * Span + 8);
          check_switch(time_value, $sformatf("commit %0d lane %0d kind %0d", 4 * pass + step,
                                             time_value % 4, kind));
          check_ports(port_settled(last_time), time_value + 4 * Span, HCE_TOLERANCE,
                      $sformatf("before and after commit %0d", 4 * pass + step));
          last_time = time_value;
          env.dac.clear_capture();
          clocks($urandom_range(40, 10));
        end
      end
      for (int lane = 0; lane < 4; lane++)
        scoreboard.check(decided[lane] > 0, $sformatf("lane %0d commits decided %0d samples",
                                                       lane, decided[lane]));
      $display("offset commits: worst error against the right set %0.3f of the set distance",
               worst);
    endtask
  endclass

  // ==========================================================================
  // relative_phase: inter-output phase and delay against the ideal
  // ==========================================================================
  // Four tones on bins of a 2,048-sample window are driven at a time, and
  // each bin gives the phase of output 1 against output 0. The delay
  // difference is the slope of that phase over frequency.
  //
  // Tolerance. The sine table rounds each output's phase to 2^-12 turn, at
  // most 2^-13 turn either way, so the difference can be off by 2^-12 turn
  // (0.088 deg). The interpolator is held to an error of -50 dB against the
  // ideal tap in the band of +-0.3 fs, which bounds each output's phase
  // error by asin(10^-2.5) (0.181 deg). The phase tolerance is the sum,
  // 0.450 deg. The table rounding is the same at every frequency and drops
  // out of the slope, so the delay tolerance is the slope that the
  // interpolation terms alone can produce over the bins used.
  class hce_test_relative_phase extends hce_array_test;
    localparam int  Window     = 2048;
    localparam real RoundTurns = 1.0 / 4096.0;

    real cosine[Window];
    real sine[Window];

    real phase_tolerance;
    real interpolation_tolerance;
    real delay_tolerance;
    real worst_phase;
    real sum_phase;
    int  phase_count;
    real worst_delay;
    real sum_delay;
    int  delay_count;

    function new(hce_env env);
      super.new("relative_phase", env);
      interpolation_tolerance = $asin(10.0 ** (-50.0 / 20.0));
      phase_tolerance = HCE_TWO_PI * RoundTurns + 2.0 * interpolation_tolerance;
      for (int index = 0; index < Window; index++) begin
        cosine[index] = $cos(HCE_TWO_PI * index / Window);
        sine[index] = $sin(HCE_TWO_PI * index / Window);
      end
    endfunction

    virtual function longint clock_limit();
      return 80000;
    endfunction

    static function real wrap(real angle);
      while (angle > HCE_TWO_PI / 2.0)
        angle -= HCE_TWO_PI;
      while (angle <= -HCE_TWO_PI / 2.0)
        angle += HCE_TWO_PI;
      return angle;
    endfunction

    static function real magnitude(real value);
      return (value < 0.0) ? -value : value;
    endfunction

    static function real degrees(real angle);
      return angle * 360.0 / HCE_TWO_PI;
    endfunction

    // Phase of output 1 against output 0 at each bin over one window
    function void measure(longint first, int tone_bins[4], output real phase[4], output bit ok);
      real    sum_i[2][4];
      real    sum_q[2][4];
      int     point;
      real    re;
      real    im;
      int     value_i;
      int     value_q;
      ok = 1;
      foreach (sum_i[port, tone]) begin
        sum_i[port][tone] = 0.0;
        sum_q[port][tone] = 0.0;
      end
      for (longint sample = first; sample < first + Window; sample++) begin
        for (int port = 0; port < 2; port++) begin
          if (!captured_sample(port, sample, value_i, value_q)) begin
            ok = 0;
            return;
          end
          for (int tone = 0; tone < 4; tone++) begin
            point = int'((longint'(tone_bins[tone]) * sample) & (Window - 1));
            sum_i[port][tone] += value_i * cosine[point] + value_q * sine[point];
            sum_q[port][tone] += value_q * cosine[point] - value_i * sine[point];
          end
        end
      end
      for (int tone = 0; tone < 4; tone++) begin
        re = sum_i[1][tone] * sum_i[0][tone] + sum_q[1][tone] * sum_q[0][tone];
        im = sum_q[1][tone] * sum_i[0][tone] - sum_i[1][tone] * sum_q[0][tone];
        phase[tone] = $atan2(im, re);
      end
    endfunction

    task one_config(int index, bit [19:0] offset0, bit [19:0] offset1, bit [15:0] poffset0,
                    bit [15:0] poffset1, ref int tap);
      hce_tap_record record;
      hce_stimulus   stimulus;
      longint        time_value;
      longint        first;
      int            bin_table[2][4];
      int            tone_bins[4];
      real           phase[4];
      real           frequency[8];
      real           unwrapped[8];
      real           ideal;
      real           error;
      real           offset_turns;
      real           difference;
      real           mean_f;
      real           mean_p;
      real           sxx;
      real           sxy;
      real           spread;
      real           measured;
      real           delay_error;
      bit            ok;
      bit [11:0]     mask;
      int            count;

      bin_table = '{'{-573, -246, 102, 430}, '{-410, -82, 266, 573}};
      mask = 12'd1 << tap;
      stage(tap, disabled_tap());
      tap = $urandom_range(11);
      mask[tap] = 1'b1;
      record = offset_tap(mu_delay($urandom_range(300, 10), $urandom_range(16'hFFFF)), offset0,
                          offset1, poffset0, poffset1, 12000, random_gain(0, 4000), $urandom);
      stage(tap, record);
      wait_applied();
      time_value = plan(64 + 20, $urandom_range(3));
      commit_offsets(time_value, mask);
      difference = real'(taken(offset1) - taken(offset0)) / HCE_OFFSET_UNIT;
      offset_turns = real'(int'(poffset1) - int'(poffset0)) / HCE_OFFSET_UNIT;

      count = 0;
      for (int set = 0; set < 2; set++) begin
        stimulus = env.adc[0].stimulus;
        stimulus.kind = HCE_STIM_TONES;
        stimulus.tones = 4;
        for (int tone = 0; tone < 4; tone++) begin
          tone_bins[tone] = bin_table[set][tone];
          stimulus.tone_freq[tone] = tone_bins[tone] * (1048576 / Window);
          stimulus.tone_phase[tone] = $urandom_range(1048575);
          stimulus.tone_amplitude[tone] = 450;
        end
        stimulus_changed(0);
        wait_applied();
        first = port_settled(time_value + 1) + 8;
        capture(1);
        until_output(first + Window);
        measure(first, tone_bins, phase, ok);
        capture(0);
        if (!ok) begin
          scoreboard.check(0, $sformatf("config %0d: window at %0d captured", index, first));
          continue;
        end
        for (int tone = 0; tone < 4; tone++) begin
          frequency[count] = real'(tone_bins[tone]) / Window;
          ideal = HCE_TWO_PI * (offset_turns - frequency[count] * difference);
          error = wrap(phase[tone] - ideal);
          unwrapped[count] = ideal + error;
          if (magnitude(error) > worst_phase)
            worst_phase = magnitude(error);
          sum_phase += error * error;
          phase_count++;
          $display("config %0d tap %0d f %0.4f: phase %8.3f deg, ideal %8.3f deg, error %0.4f deg",
                   index, tap, frequency[count], degrees(wrap(phase[tone])), degrees(wrap(ideal)),
                   degrees(error));
          scoreboard.check(magnitude(error) <= phase_tolerance,
                           $sformatf("config %0d f %0.4f: phase error %0.4f deg within %0.3f deg",
                                     index, frequency[count], degrees(error),
                                     degrees(phase_tolerance)));
          count++;
        end
      end
      if (count != 8)
        return;

      // Least-squares slope of phase over frequency
      mean_f = 0.0;
      mean_p = 0.0;
      for (int point = 0; point < 8; point++) begin
        mean_f += frequency[point] / 8.0;
        mean_p += unwrapped[point] / 8.0;
      end
      sxx = 0.0;
      sxy = 0.0;
      spread = 0.0;
      for (int point = 0; point < 8; point++) begin
        sxx += (frequency[point] - mean_f) ** 2;
        sxy += (frequency[point] - mean_f) * (unwrapped[point] - mean_p);
        spread += magnitude(frequency[point] - mean_f);
      end
      measured = -sxy / sxx / HCE_TWO_PI;
      delay_tolerance = 2.0 * interpolation_tolerance * spread / sxx / HCE_TWO_PI;
      delay_error = measured - difference;
      if (magnitude(delay_error) > worst_delay)
        worst_delay = magnitude(delay_error);
      sum_delay += delay_error * delay_error;
      delay_count++;
      $display("config %0d: O_1 - O_0 %0.6f samples, measured %0.6f, error %0.3f ps (tolerance %0.3f ps)",
               index, difference, measured, delay_error * HCE_SAMPLE_PS,
               delay_tolerance * HCE_SAMPLE_PS);
      scoreboard.check(magnitude(delay_error) <= delay_tolerance,
                       $sformatf("config %0d: delay error %0.4f ps within %0.3f ps", index,
                                 delay_error * HCE_SAMPLE_PS, delay_tolerance * HCE_SAMPLE_PS));
    endtask

    task body();
      bit [19:0] base;
      bit [15:0] turn;
      int        tap;

      read_config();
      clocks(40);
      tap = $urandom_range(11);

      one_config(0, 20'h00000, 20'h00000, 16'h0000, 16'h0000, tap);
      turn = 16'($urandom);
      base = 20'($urandom_range(20'h80000));
      one_config(1, base, base, turn, turn, tap);
      one_config(2, 20'h00000, 20'h04000, 16'($urandom), 16'($urandom), tap);
      one_config(3, 20'h00000, 20'h80000, 16'h0000, 16'h4000, tap);
      one_config(4, 20'h58000, 20'h20000, 16'($urandom), 16'($urandom), tap);
      base = 20'($urandom_range(20'h7FFFE));
      turn = 16'($urandom);
      one_config(5, base, base + 1, turn, turn + 16'd16, tap);
      one_config(6, 20'h80000, 20'(20'h80001 + $urandom_range(20'h7FFFE)), 16'($urandom),
                 16'($urandom), tap);
      for (int index = 7; index < 10; index++)
        one_config(index, 20'($urandom_range(20'h80000)), 20'($urandom_range(20'h80000)),
                   16'($urandom), 16'($urandom), tap);

      $display("relative phase: %0d tones, worst error %0.4f deg, rms %0.4f deg, tolerance %0.3f deg",
               phase_count, degrees(worst_phase), degrees($sqrt(sum_phase / phase_count)),
               degrees(phase_tolerance));
      $display("relative delay: %0d configs, worst error %0.4f ps, rms %0.4f ps (%0.6f samples worst)",
               delay_count, worst_delay * HCE_SAMPLE_PS,
               $sqrt(sum_delay / delay_count) * HCE_SAMPLE_PS, worst_delay);
      scoreboard.check(phase_count == 80 && delay_count == 10,
                       $sformatf("%0d phases and %0d delays measured", phase_count, delay_count));
    endtask
  endclass

  // ==========================================================================
  // max_delay: largest delay with the largest offset
  // ==========================================================================
  // The offset is added after the delay clamp, so only tap 7, held at DMAX
  // by its rate, may raise CLAMP.
  class hce_test_array_max_delay extends hce_array_test;
    function new(hce_env env);
      super.new("max_delay", env);
    endfunction

    virtual function longint clock_limit();
      return 60000;
    endfunction

    task body();
      hce_tap_record record;
      bit [19:0]     second[4];
      bit [31:0]     value;
      longint        time_value;

      tones_both();
      read_config();
      second = '{20'h00000, 20'h80000, 20'hFFFFF, 20'h7FFFF};
      for (int tap = 0; tap < 4; tap++)
        stage(tap, offset_tap(mu_delay(8191, 16'hFFFF, 0), 20'h80000, second[tap], 16'($urandom),
                              16'($urandom), random_gain(800, 1500), random_gain(0, 800),
                              $urandom));
      stage(4, offset_tap(HCE_DMAX, 20'h80000, 20'h80000, 0, 16'h8000, 2000, 0, 0));
      stage(5, offset_tap(mu_delay(8191, 0, 0), 20'hFFFFF, 20'h00000, 0, 0, 1500, 800, 0));
      stage(6, offset_tap(mu_delay(8190, 16'h8000, 0), 20'h18000, 20'h78000, 16'($urandom),
                          16'($urandom), -1500, 0, $urandom));
      record = offset_tap(HCE_DMAX - longint'($urandom_range(1 << 30)), 20'hFFFFF, 20'h80000,
                          16'($urandom), 16'($urandom), 1200, -600, $urandom);
      record.rate = 32'h7FFF_FFFF;
      stage(7, record);
      time_value = plan(64, $urandom_range(3));
      commit_offsets(time_value, 12'h0FF);
      capture(1);
      until_clock(2080);
      ports_window(8300, 8300 + 1600, "full history at the largest delays and offsets");

      // CLAMP from the delay sums only
      read_data(HCE_REG_CLAMP, value);
      scoreboard.check(value == 32'h0000_0080, $sformatf("CLAMP 0x%08h, only tap 7 held", value));
      write_ok(HCE_REG_CLAMP, 32'h0000_0FFF);
      clocks(20);
      read_data(HCE_REG_CLAMP, value);
      scoreboard.check(value == 32'h0000_0080, $sformatf("CLAMP 0x%08h after a clear", value));
    endtask
  endclass

  // ==========================================================================
  // latency: impulse through both outputs from the one input
  // ==========================================================================
  // The last setting delays output 1 by a whole-sample offset, which moves
  // its peak by that many samples and leaves L unchanged.
  class hce_test_array_latency extends hce_test_latency;
    function new(hce_env env);
      super.new(env);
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
      int            measured[2];
      int            first_measure;
      int            delay;
      int            shift;
      bit            offset_binary;
      int            attenuation_value;

      read_config();
      read_data(HCE_REG_LATENCY, latency_value);
      scoreboard.check(latency_value[7:0] == 34,
                       $sformatf("LATENCY %0d is 34, as in the duplex build", latency_value[7:0]));
      first_measure = -1;
      for (int config_index = 0; config_index < 7; config_index++) begin
        delay = (config_index == 0) ? 0 : (config_index == 5) ? 1000 : $urandom_range(64);
        shift = (config_index == 6) ? $urandom_range(8, 1) : 0;
        offset_binary = (config_index == 2 || config_index == 4);
        attenuation_value = (config_index == 3) ? 16'h4000 : (config_index == 4) ? 16'hFFFF
                                                                               : 16'h8000;
        env.adc[0].stimulus.kind = HCE_STIM_ZERO;
        write_ok(hce_out_addr(0, HCE_OUT_CTRL), offset_binary);
        write_ok(hce_out_addr(1, HCE_OUT_CTRL), offset_binary);
        write_ok(hce_out_addr(0, HCE_OUT_ATTEN), attenuation_value);
        write_ok(hce_out_addr(1, HCE_OUT_ATTEN), attenuation_value);
        record = fixed_tap(mu_delay(delay, 0, 0), (config_index == 3) ? -12000 : 8000, 0,
                           (config_index == 1) ? 32'h4000_0000 : 32'h0);
        record.load_offset = 1;
        record.offset1 = 20'(shift << 16);
        record.poffset1 = (config_index == 1) ? 16'hC000 : 16'h0000;
        stage(config_index % 12, record);
        if (config_index > 0)
          stage((config_index - 1) % 12, disabled_tap());
        // The impulse of the previous configuration must be older than the
        // new delay at the commit, or the new tap plays it again
        time_value = plan(64, 0);
        if (time_value <= impulse + delay + 24)
          time_value = 4 * ((impulse + delay + 24) / 4 + 1);
        commit_ok(time_value, 12'h7F);
        until_clock(time_value / 4 + 20);
        impulse = 4 * (now() + 20) + $urandom_range(3);
        env.adc[0].stimulus.set_impulse(impulse, 1800, -700);
        capture(1);
        // The wait covers the longest delay and offset of the run, 1008
        // samples, so that this impulse cannot reach the capture of a later
        // configuration.
        until_clock(impulse / 4 + 1008 / 4 + 2 * env.latency + 20);
        capture(0);
        for (int port = 0; port < 2; port++) begin
          find_peak(port, offset_binary, clock, lane, peak);
          position = impulse + delay + ((port == 1) ? shift : 0);
          measured[port] = int'(clock - 1 - position / 4);
          $display("config %0d output %0d: delay %0d offset %0d, peak %0d at clock %0d lane %0d, L %0d",
                   config_index, port, delay, (port == 1) ? shift : 0, peak, clock, lane,
                   measured[port]);
          scoreboard.check(peak > 1000, $sformatf("config %0d output %0d: impulse seen",
                                                  config_index, port));
          scoreboard.check(lane == position % 4,
                           $sformatf("config %0d output %0d: peak in lane %0d", config_index,
                                     port, lane));
          scoreboard.check(measured[port] == int'(latency_value[7:0]),
                           $sformatf("config %0d output %0d: measured L %0d is LATENCY %0d",
                                     config_index, port, measured[port], latency_value[7:0]));
          if (first_measure < 0)
            first_measure = measured[port];
          scoreboard.check(measured[port] == first_measure,
                           $sformatf("config %0d output %0d: L %0d as in the first configuration",
                                     config_index, port, measured[port]));
        end
        scoreboard.check(measured[0] == measured[1],
                         $sformatf("config %0d: L %0d and %0d on the two outputs", config_index,
                                   measured[0], measured[1]));
      end
      env.adc[0].stimulus.kind = HCE_STIM_ZERO;
    endtask
  endclass

  // ==========================================================================
  // full_scale: saturation on both outputs, output 1 turned by half a turn
  // ==========================================================================
  // Q_1 of 0x8000 makes the output 1 coefficient exactly the negative of the
  // output 0 one, so the two outputs sit on opposite rails from one input.
  class hce_test_array_full_scale extends hce_test_full_scale;
    function new(hce_env env);
      super.new(env);
    endfunction

    // The one input serves both outputs
    function void set_inputs();
      env.adc[0].stimulus.set_constant(2047, -2048);
    endfunction

    function void set_offsets(hce_tap_record record);
      record.load_offset = 1;
      record.offset0 = 20'($urandom_range(20'h80000));
      record.offset1 = 20'($urandom);
      record.poffset1 = 16'h8000;
    endfunction

    // Delay offsets of up to 8 samples hold the rails back
    function int rail_margin();
      return 60;
    endfunction
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================
  function automatic hce_test_base hce_make_array_test(string name, hce_env env);
    hce_test_offset_limits    offset_limits;
    hce_test_offset_commit    offset_commit;
    hce_test_relative_phase   relative_phase;
    hce_test_array_max_delay  max_delay;
    hce_test_array_latency    latency;
    hce_test_array_full_scale full_scale;
    case (name)
      "offset_limits": begin
        offset_limits = new(env);
        return offset_limits;
      end
      "offset_commit": begin
        offset_commit = new(env);
        return offset_commit;
      end
      "relative_phase": begin
        relative_phase = new(env);
        return relative_phase;
      end
      "max_delay": begin
        max_delay = new(env);
        return max_delay;
      end
      "latency": begin
        latency = new(env);
        return latency;
      end
      "full_scale": begin
        full_scale = new(env);
        return full_scale;
      end
      default: return null;
    endcase
  endfunction

endpackage
