// ============================================================================
// hce_tests_arith.sv  Arithmetic corner tests of both tops
// ============================================================================

`timescale 1ps/1ps

package hce_tests_arith_pkg;

  import hce_tb_pkg::*;

  `include "hce_params.vh"
  `include "hce_record.vh"
  `include "hce_regmap.vh"

  localparam longint ARITH_SAMPLE   = 64'd1 << 40;
  localparam int     ARITH_RAIL     = 32767;
  localparam int     ARITH_FLOOR    = -32768;
  localparam int     ARITH_NEAR     = 8;
  localparam int     ARITH_FULL     = 30000;
  localparam longint ARITH_HISTORY  = 2100;
  localparam int     ARITH_PATTERNS = 6;

  typedef struct {
    longint values;
    longint rail_high;
    longint rail_low;
    longint near_high;
    longint near_low;
    longint full_high;
    longint full_low;
    longint peak;
  } hce_arith_tally_t;

  // ==========================================================================
  // Shared steps
  // ==========================================================================
  virtual class hce_arith_test extends hce_test_base;
    bit               array;
    hce_arith_tally_t total[2];

    function new(string name, hce_env env);
      super.new(name, env);
      array = (env.build == HCE_MODEL_ARRAY);
    endfunction

    // ------------------------------------------------------------------------
    // Inputs
    // ------------------------------------------------------------------------
    // The Array build has one input, and adc[1] is the same driver as adc[0]
    function int inputs();
      return array ? 1 : 2;
    endfunction

    // Patterns: constant +2047, constant -2048, alternating rails, random
    // rails, uniform, and the rail pair (2047, -2048) on I and Q
    function void pattern(int kind);
      for (int port = 0; port < inputs(); port++) begin
        case (kind)
          0, 1, 2, 3: begin
            env.adc[port].stimulus.kind = HCE_STIM_FULL_SCALE;
            env.adc[port].stimulus.pattern = kind;
          end
          4: env.adc[port].stimulus.kind = HCE_STIM_UNIFORM;
          default: env.adc[port].stimulus.set_constant(2047, -2048);
        endcase
        stimulus_changed(port);
      end
    endfunction

    // Output 1 mirrors output 0. In the duplex build its input is the
    // complement, which maps each rail onto the other, and in the Array
    // build its phase offset turns it by half a turn (see mirror).
    function void constant_mirrored(int value_i, int value_q);
      env.adc[0].stimulus.set_constant(value_i, value_q);
      stimulus_changed(0);
      if (!array) begin
        env.adc[1].stimulus.set_constant(~value_i, ~value_q);
        stimulus_changed(1);
      end
    endfunction

    function void mirror(hce_tap_record record);
      record.load_offset = 1;
      record.offset0 = 20'h0_0000;
      record.offset1 = 20'h0_0000;
      record.poffset0 = 16'h0000;
      record.poffset1 = 16'h8000;
    endfunction

    function void tones(int amplitude, int max_freq = 314572);
      for (int port = 0; port < inputs(); port++) begin
        env.adc[port].stimulus.set_tone(int'($urandom_range(2 * max_freq)) - max_freq, amplitude);
        stimulus_changed(port);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    task atten_both(int value);
      write_ok(hce_out_addr(0, HCE_OUT_ATTEN), value);
      write_ok(hce_out_addr(1, HCE_OUT_ATTEN), value);
    endtask

    // Flags and counters against the model
    task read_flags();
      bit [31:0] value;
      read_data(HCE_REG_STATUS, value);
      read_data(HCE_REG_CLAMP, value);
      for (int port = 0; port < 2; port++) begin
        read_data(hce_out_addr(port, HCE_OUT_SAT_I), value);
        read_data(hce_out_addr(port, HCE_OUT_SAT_Q), value);
      end
    endtask

    task clear_clamp();
      write_ok(HCE_REG_CLAMP, 32'h0000_0FFF);
      write_ok(HCE_REG_STATUS, 32'd1 << HCE_ST_CLAMP);
    endtask

    task read_clamp(output bit [11:0] bits);
      bit [31:0] value;
      read_data(HCE_REG_CLAMP, value);
      bits = value[11:0];
    endtask

    // ------------------------------------------------------------------------
    // Records
    // ------------------------------------------------------------------------
    static function longint at(longint whole, int mu, longint low = 0);
      return (whole << 40) | (longint'(mu & 'hFFFF) << 24) | (low & 64'hFF_FFFF);
    endfunction

    // Copy of the staged record with no load bit set, so that a partial
    // commit rewrites only the words it changes
    function hce_tap_record partial_of(int tap);
      hce_tap_record record;
      if (staged_record[tap] != null) begin
        record = staged_record[tap].copy();
      end else begin
        record = new();
        record.clear();
      end
      {record.load_delay, record.load_rate, record.load_phase, record.load_freq, record.load_gain,
       record.load_enable, record.load_offset} = '0;
      return record;
    endfunction

    // Gain load only, ramping to the target in the given length
    function hce_tap_record ramp_tap(int tap, longint time_value, int target_i, int target_q,
                                     int length);
      hce_tap_record record;
      record = partial_of(tap);
      record.load_gain = 1;
      record.gain_i = 16'(target_i);
      record.gain_q = 16'(target_q);
      record.ramp = 16'(length);
      record.step_i = track[tap].ramp_step(time_value, 0, target_i, length);
      record.step_q = track[tap].ramp_step(time_value, 1, target_q, length);
      return record;
    endfunction

    function hce_tap_record rate_only(int tap, int rate);
      hce_tap_record record;
      record = partial_of(tap);
      record.load_rate = 1;
      record.rate = rate;
      return record;
    endfunction

    // Commit at exactly the planned time, which the corner depends on
    task commit_exact(longint time_value, bit [11:0] mask, string what);
      scoreboard.check(ensure_lead(time_value) == time_value,
                       $sformatf("%s: commit at sample %0d still ahead of the lead at clock %0d",
                                 what, time_value, now()));
      commit_ok(time_value, mask);
    endtask

    // The trajectories of the test, not the design, confirm that a corner
    // falls on the planned sample
    function void aim_delay(int tap, longint sample, longint expected, string what);
      longint reached;
      reached = state_at(tap, sample).delay_at(sample);
      scoreboard.check(reached == expected,
                       $sformatf("%s: tap %0d delay 0x%014h at sample %0d, aimed at 0x%014h", what,
                                 tap, reached, sample, expected));
    endfunction

    function void aim_phase(int tap, longint sample, bit [31:0] expected, string what);
      bit [31:0] reached;
      reached = 32'(state_at(tap, sample).phase_at(sample));
      scoreboard.check(reached == expected,
                       $sformatf("%s: tap %0d phase 0x%08h at sample %0d, aimed at 0x%08h", what,
                                 tap, reached, sample, expected));
    endfunction

    // ------------------------------------------------------------------------
    // Captured codes
    // ------------------------------------------------------------------------
    function hce_arith_tally_t tally(int port, longint first, longint last);
      hce_arith_tally_t result;
      longint           sample;
      int               value;
      result = '{default: 0};
      for (int index = 0; index < env.dac.captured[port].size(); index++) begin
        for (int lane = 0; lane < 4; lane++) begin
          sample = 4 * env.dac.captured[port][index].m + lane;
          if (sample < first || sample > last)
            continue;
          for (int part = 0; part < 2; part++) begin
            value = part ? env.dac.captured[port][index].q[lane]
                         : env.dac.captured[port][index].i[lane];
            result.values++;
            if (value == ARITH_RAIL)
              result.rail_high++;
            else if (value == ARITH_FLOOR)
              result.rail_low++;
            else if (value >= ARITH_RAIL - ARITH_NEAR)
              result.near_high++;
            else if (value <= ARITH_FLOOR + ARITH_NEAR)
              result.near_low++;
            if (value >= ARITH_FULL)
              result.full_high++;
            if (value <= -ARITH_FULL)
              result.full_low++;
            if (value > result.peak)
              result.peak = value;
            if (-value > result.peak)
              result.peak = -value;
          end
        end
      end
      return result;
    endfunction

    // Capture into the totals
    function void collect(string what);
      hce_arith_tally_t part;
      for (int port = 0; port < 2; port++) begin
        part = tally(port, 0, 64'h7FFF_FFFF_FFFF);
        $display("%s output %0d: %0d codes, peak %0d, rails %0d/%0d, near rails %0d/%0d, beyond 30000 %0d/%0d",
                 what, port, part.values, part.peak, part.rail_high, part.rail_low,
                 part.near_high, part.near_low, part.full_high, part.full_low);
        total[port].values += part.values;
        total[port].rail_high += part.rail_high;
        total[port].rail_low += part.rail_low;
        total[port].near_high += part.near_high;
        total[port].near_low += part.near_low;
        total[port].full_high += part.full_high;
        total[port].full_low += part.full_low;
        if (part.peak > total[port].peak)
          total[port].peak = part.peak;
      end
      env.dac.clear_capture();
    endfunction

    function void reset_totals();
      total[0] = '{default: 0};
      total[1] = '{default: 0};
    endfunction
  endclass

  // ==========================================================================
  // arith_farrow: full-scale windows at the extreme fractions on every tap
  // ==========================================================================
  // Each round one probe tap has a coefficient of exactly +-1 or +-2 (phase
  // on a quadrant), so one LSB of its interpolator output is about one DAC
  // LSB. The other taps add small gains at corner fractions. The fractions
  // cover u = -32768 and u = 32767 with the bits below mu all clear or all
  // set. The random-rail input places every sign pattern of the ten-sample
  // window under each fraction many times per round.
  class hce_test_arith_farrow extends hce_arith_test;
    int        mus[7];
    int        probe_gain[5];
    int        probe_atten[5];
    bit [31:0] probe_phase[5];

    function new(hce_env env);
      super.new("arith_farrow", env);
      mus = '{'h0000, 'h0001, 'h7FFF, 'h8000, 'h8001, 'hFFFE, 'hFFFF};
      probe_gain = '{16384, -16384, -32768, 32767, 8192};
      probe_atten = '{'h7800, 'h7800, 'h4000, 'h4000, 'h8000};
      probe_phase = '{32'h0000_0000, 32'h4000_0000, 32'h8000_0000, 32'hC000_0000,
                      32'hFFF8_0000};
    endfunction

    virtual function longint clock_limit();
      return 60000;
    endfunction

    function longint corner_delay(int whole, int index);
      return at(whole, mus[index % 7], ((index / 7) % 2) ? 64'hFF_FFFF : 64'h0);
    endfunction

    task body();
      hce_tap_record record;
      longint        time_value;
      int            probe;
      int            choice;
      int            gain;

      read_config();
      capture(1);
      clocks(40);
      for (int round = 0; round < 28; round++) begin
        probe = round % 12;
        choice = round % 5;
        pattern(round % ARITH_PATTERNS);
        atten_both(probe_atten[choice]);
        for (int tap = 0; tap < 12; tap++) begin
          if (tap == probe) begin
            record = fixed_tap(corner_delay($urandom_range(24, 2), round % 14), probe_gain[choice],
                               0, probe_phase[(round / 5) % 5]);
          end else begin
            gain = random_gain(20, 110);
            record = fixed_tap(corner_delay($urandom_range(60, 0), $urandom_range(13)), gain,
                               random_gain(0, 110), $urandom);
          end
          stage(tap, record);
        end
        wait_applied();
        time_value = ensure_lead(plan(64, round % 4));
        commit_ok(time_value, 12'hFFF);
        until_output(time_value + 600);
        collect($sformatf("round %0d probe tap %0d mu 0x%04h pattern %0d", round, probe,
                          mus[(round % 14) % 7], round % ARITH_PATTERNS));
      end
      read_flags();
      for (int port = 0; port < 2; port++)
        scoreboard.check(total[port].full_high > 0 && total[port].full_low > 0,
                         $sformatf("output %0d reached +-30000 through the probe taps (%0d, %0d)",
                                   port, total[port].full_high, total[port].full_low));
    endtask
  endclass

  // ==========================================================================
  // arith_combiner: coefficient extremes, wide sums and both rails
  // ==========================================================================
  // A slow gain ramp on constant rail inputs walks both outputs across both
  // rails, one code or less per sample, so the codes just below the rails,
  // the rails and saturation all occur. Twelve taps at the coefficient
  // extremes then make the largest sums, which attenuations down to one LSB
  // bring back into the DAC range.
  class hce_test_arith_combiner extends hce_arith_test;
    function new(hce_env env);
      super.new("arith_combiner", env);
    endfunction

    virtual function longint clock_limit();
      return 60000;
    endfunction

    task sweep();
      hce_tap_record record;
      longint        time_value;
      longint        start;

      constant_mirrored(2047, -2048);
      atten_both('h8000);
      record = fixed_tap(at(20, 0), 15000, 0);
      mirror(record);
      stage(0, record);
      time_value = ensure_lead(plan(64, 1));
      commit_ok(time_value, 12'h001);
      start = time_value + 200;
      until_output(start);
      env.dac.clear_capture();

      // Up across the rails, ending on lane 3, then down ending on lane 0
      time_value = plan(64 + 40, 2);
      record = ramp_tap(0, time_value, 17000, 0, 8001);
      stage(0, record);
      commit_exact(time_value, 12'h001, "upward ramp");
      until_output(time_value + 8100);
      time_value = plan(64 + 40, 0);
      record = ramp_tap(0, time_value, 15000, 0, 8000);
      stage(0, record);
      commit_exact(time_value, 12'h001, "downward ramp");
      until_output(time_value + 8100);
      reset_totals();
      collect("gain sweep across the rails");
      for (int port = 0; port < 2; port++) begin
        scoreboard.check(total[port].near_high > 0 && total[port].near_low > 0,
                         $sformatf("sweep: output %0d shows codes just inside both rails (%0d, %0d)",
                                   port, total[port].near_high, total[port].near_low));
        scoreboard.check(total[port].rail_high > 0 && total[port].rail_low > 0,
                         $sformatf("sweep: output %0d reaches both rails (%0d, %0d)", port,
                                   total[port].rail_high, total[port].rail_low));
      end
      read_flags();
    endtask

    // Gains and phases of the coefficient extremes: c = (32768, 32768),
    // about -46341 from two 32-bit products, the table rounding wrap,
    // c = (32768, -32768) and the smallest gains
    task extremes();
      hce_tap_record record;
      longint        time_value;
      int            gain_i[7];
      int            gain_q[7];
      bit [31:0]     phase[7];
      int            attens[5];

      gain_i = '{-32768, -32768, 32767, -32768, 32767, -32768, -1};
      gain_q = '{-32768, 32767, -32768, 0, 32767, -32768, -1};
      phase = '{32'h8000_0000, 32'h2000_0000, 32'hA000_0000, 32'hFFF8_0000, 32'h6000_0000,
                32'h4000_0000, 32'h0007_FFFF};
      attens = '{'hFFFF, 'h0001, 'h0013, 'h0100, 'h8000};
      reset_totals();
      for (int combo = 0; combo < 7; combo++) begin
        if (combo % 2 == 0)
          constant_mirrored(2047, -2048);
        else
          pattern(3);
        for (int tap = 0; tap < 12; tap++) begin
          record = fixed_tap(at(20, 0), gain_i[combo], gain_q[combo], phase[combo]);
          mirror(record);
          stage(tap, record);
        end
        wait_applied();
        time_value = ensure_lead(plan(64, combo % 4));
        commit_ok(time_value, 12'hFFF);
        foreach (attens[index]) begin
          atten_both(attens[index]);
          clocks(60);
        end
        until_output(4 * now());
        collect($sformatf("combination %0d", combo));
        read_flags();
      end
      for (int port = 0; port < 2; port++)
        scoreboard.check(total[port].rail_high > 0 && total[port].rail_low > 0,
                         $sformatf("twelve taps: output %0d saturates at both rails (%0d, %0d)",
                                   port, total[port].rail_high, total[port].rail_low));
    endtask

    task body();
      read_config();
      capture(1);
      clocks(40);
      sweep();
      extremes();
    endtask
  endclass

  // ==========================================================================
  // arith_delay: carry chains, carries at commits, long runs and clamps
  // ==========================================================================
  // With rate +1 the fraction 2^40 - c carries through all 53 bits of the
  // delay c samples after the commit, and with rate -1 a borrow does the
  // same. Each tap puts its carry on a chosen lane.
  class hce_test_arith_delay extends hce_arith_test;
    int rates[12];

    function new(hce_env env);
      super.new("arith_delay", env);
      rates = '{1, 1, 1, 1, -1, -1, -1, -1, 32'h7FFF_FFFF, 32'h8000_0000, 32'h0100_0000,
                32'hFF00_0000};
    endfunction

    virtual function longint clock_limit();
      return 80000;
    endfunction

    // Delay loaded at the commit so that the delay is an exact integer
    // (rate > 0) or one LSB below one (rate < 0) steps samples later
    static function longint reach_integer(longint whole, int rate, longint steps);
      if (rate > 0)
        return (whole << 40) - steps * longint'(rate);
      return (whole << 40) - 1 + steps * (-longint'(rate));
    endfunction

    task carry_chains();
      hce_tap_record record;
      longint        time_value;
      longint        steps;
      longint        whole[12];
      longint        aim[12];
      int            lane;

      for (int round = 0; round < 4; round++) begin
        lane = round;
        time_value = plan(64 + 500, lane);
        for (int tap = 0; tap < 12; tap++) begin
          steps = 4 * (4 + 3 * tap) + ((tap + round - lane) & 3);
          whole[tap] = $urandom_range(600, 300);
          aim[tap] = time_value + steps;
          record = fixed_tap(reach_integer(whole[tap], rates[tap], steps),
                             random_gain(600, 1400), random_gain(0, 600), $urandom);
          record.rate = rates[tap];
          stage(tap, record);
        end
        wait_applied();
        commit_exact(time_value, 12'hFFF, $sformatf("carry round %0d", round));
        for (int tap = 0; tap < 12; tap++)
          aim_delay(tap, aim[tap], (whole[tap] << 40) - ((rates[tap] < 0) ? 1 : 0),
                    "carry chain");
        until_output(time_value + 4 * 60);
        collect($sformatf("carry chains, commit lane %0d", lane));
      end
    endtask

    // The second commit loads only new rates at the sample where every
    // tap's delay carries, so the base delay of the commit holds the carry
    task carry_at_commit();
      hce_tap_record record;
      longint        time_value;
      longint        turn_time;
      longint        steps;
      longint        whole[12];

      for (int round = 0; round < 4; round++) begin
        time_value = plan(64 + 500, $urandom_range(3));
        turn_time = time_value + 4 * 400 + ((round - time_value) & 3);
        steps = turn_time - time_value;
        for (int tap = 0; tap < 12; tap++) begin
          whole[tap] = $urandom_range(1200, 800);
          record = fixed_tap(reach_integer(whole[tap], rates[tap], steps),
                             random_gain(600, 1400), random_gain(0, 600), $urandom);
          record.rate = rates[tap];
          stage(tap, record);
        end
        wait_applied();
        commit_exact(time_value, 12'hFFF, $sformatf("carry commit round %0d", round));
        for (int tap = 0; tap < 12; tap++)
          aim_delay(tap, turn_time, (whole[tap] << 40) - ((rates[tap] < 0) ? 1 : 0),
                    "carry at the commit");
        wait_applied();
        for (int tap = 0; tap < 12; tap++)
          stage(tap, rate_only(tap, -rates[(tap + round + 1) % 12]));
        commit_exact(turn_time, 12'hFFF, $sformatf("rate change on the carry, lane %0d",
                                                   turn_time % 4));
        until_output(turn_time + 4 * 40);
        collect($sformatf("rate change on the carry, lane %0d", turn_time % 4));
      end
    endtask

    // Carry-corner rates, 6,000 clocks
    task long_run();
      hce_tap_record record;
      longint        time_value;
      int            rate;
      int            bit_index;
      bit [11:0]     bits;

      for (int tap = 0; tap < 12; tap++) begin
        bit_index = $urandom_range(31);
        case ($urandom_range(5))
          0: rate = 1 << bit_index;
          1: rate = -(1 << bit_index);
          2: rate = (1 << bit_index) - 1;
          3: rate = ($urandom_range(1) == 1) ? 32'h7FFF_FFFF : 32'h8000_0001;
          4: rate = ($urandom_range(1) == 1) ? 1 : -1;
          default: rate = int'($urandom);
        endcase
        record = fixed_tap(at($urandom_range(8000, 100), $urandom_range(16'hFFFF),
                              ($urandom_range(1) == 1) ? 64'hFF_FFFF : longint'($urandom_range(
                              24'hFF_FFFF))), random_gain(600, 1400), random_gain(0, 600),
                           $urandom);
        record.rate = rate;
        stage(tap, record);
      end
      wait_applied();
      time_value = ensure_lead(plan(64, $urandom_range(3)));
      commit_ok(time_value, 12'hFFF);
      for (int part = 0; part < 6; part++) begin
        clocks(1000);
        read_clamp(bits);
        collect($sformatf("long run part %0d", part));
      end
    endtask

    // Clamps reached by a step on a chosen lane: sums one LSB outside the
    // range (taps 0 to 3 above, 8 to 11 below) and sums exactly on DMAX
    // or 0 the step before leaving it (taps 4 to 7)
    task clamp_steps();
      hce_tap_record record;
      longint        time_value;
      longint        steps;
      longint        delay;
      longint        last;
      int            rate;
      int            magnitudes[4];
      bit [11:0]     bits;

      magnitudes = '{1, 32'h7FFF_FFFF, 32'h0000_0100, 32'h1234_5678};
      until_clock(ARITH_HISTORY);
      time_value = plan(64 + 500, $urandom_range(3));
      last = 0;
      for (int tap = 0; tap < 12; tap++) begin
        steps = 4 * (100 + 6 * tap) + ((tap - time_value) & 3);
        rate = magnitudes[tap % 4];
        if (tap < 4) begin
          delay = HCE_DMAX + 1 - steps * longint'(rate);
        end else if (tap < 6) begin
          delay = HCE_DMAX - steps * longint'(rate);
        end else if (tap < 8) begin
          delay = steps * longint'(rate);
          rate = -rate;
        end else begin
          delay = steps * longint'(rate) - 1;
          rate = -rate;
        end
        // Exact sums stay inside one more step, so they leave a step later
        if (tap >= 4 && tap < 8)
          steps++;
        if (time_value + steps > last)
          last = time_value + steps;
        record = fixed_tap(delay, random_gain(600, 1400), random_gain(0, 600), $urandom);
        record.rate = rate;
        stage(tap, record);
      end
      wait_applied();
      commit_exact(time_value, 12'hFFF, "clamp steps");
      until_clock(time_value / 4 + 20);
      clear_clamp();
      clocks(12);
      read_clamp(bits);
      scoreboard.check(bits == 12'h000,
                       $sformatf("no tap leaves the delay range before its step (CLAMP 0x%03h)", bits));
      until_clock(last / 4 + 20);
      read_clamp(bits);
      scoreboard.check(bits == 12'hFFF,
                       $sformatf("every tap clamps after its step (CLAMP 0x%03h)", bits));
      until_output(last + 400);
      collect("clamp steps");
      read_flags();
    endtask

    task body();
      read_config();
      tones(1500);
      capture(1);
      clocks(80);
      carry_chains();
      carry_at_commit();
      long_run();
      clamp_steps();
    endtask
  endclass

  // ==========================================================================
  // arith_phase: phase sums across the wrap and the table rounding edges
  // ==========================================================================
  // Each tap's phase reaches an edge exactly on a chosen lane: the modulo
  // 2^32 wrap, a rounding edge x * 2^20 + 2^19, or 0xFFF80000, which rounds
  // up to index 4096 and so wraps to 0. The frequencies include quarter and
  // half turns, whose four-lane step wraps the phase every clock, and
  // +-1, the slowest.
  class hce_test_arith_phase extends hce_arith_test;
    int freqs[12];

    function new(hce_env env);
      super.new("arith_phase", env);
      freqs = '{1, -1, 32'h4000_0000, 32'hC000_0000, 32'h8000_0000, 32'h7FFF_FFFF,
                32'h8000_0001, 32'h0010_0000, 32'hFFF0_0000, 32'h0008_0000, 32'h3FFF_FFFF, 0};
    endfunction

    virtual function longint clock_limit();
      return 40000;
    endfunction

    function bit [31:0] edge_value(int kind);
      case (kind % 3)
        0: return 32'h0000_0000;
        1: return {12'($urandom), 20'h8_0000};
        default: return 32'hFFF8_0000;
      endcase
    endfunction

    task body();
      hce_tap_record record;
      longint        time_value;
      longint        steps;
      longint        aim[12];
      bit [31:0]     edges[12];
      int            freq;

      read_config();
      tones(1500);
      capture(1);
      clocks(80);
      for (int round = 0; round < 12; round++) begin
        time_value = plan(64 + 500, round % 4);
        for (int tap = 0; tap < 12; tap++) begin
          freq = freqs[(tap + round) % 12];
          if (freq == 0)
            freq = int'($urandom);
          steps = 4 * (2 + tap) + ((tap + round - time_value) & 3);
          edges[tap] = edge_value(tap + round);
          aim[tap] = time_value + steps;
          record = fixed_tap(at($urandom_range(40, 2), $urandom_range(16'hFFFF)),
                             random_gain(700, 1500), random_gain(0, 700),
                             32'(edges[tap] - 32'(steps) * 32'(freq)));
          record.freq = freq;
          stage(tap, record);
        end
        wait_applied();
        commit_exact(time_value, 12'hFFF, $sformatf("phase round %0d", round));
        for (int tap = 0; tap < 12; tap++)
          aim_phase(tap, aim[tap], edges[tap], $sformatf("phase round %0d", round));
        until_output(time_value + 4 * 80);
        collect($sformatf("phase round %0d", round));
      end

      // A frequency-only commit on every lane against a phase at an edge
      for (int round = 0; round < 4; round++) begin
        wait_applied();
        time_value = plan(64 + 200, round);
        for (int tap = 0; tap < 12; tap++) begin
          record = partial_of(tap);
          record.load_freq = 1;
          record.freq = freqs[(tap + 5 * round) % 12];
          stage(tap, record);
        end
        commit_exact(time_value, 12'hFFF, $sformatf("frequency commit lane %0d", round));
        until_output(time_value + 4 * 80);
        collect($sformatf("frequency commit lane %0d", round));
      end
      read_flags();
    endtask
  endclass

  // ==========================================================================
  // arith_ramp: gain ramps that end on each lane
  // ==========================================================================
  // Ramps start on every commit lane and end on every lane. Tap a follows
  // the software rule for the step, tap b takes extreme steps that wrap the
  // accumulator modulo 2^32 before the target is loaded at the end. Later
  // rounds place the next commit on the sample where the ramp ends.
  class hce_test_arith_ramp extends hce_arith_test;
    int targets[8];
    int steps[6];

    function new(hce_env env);
      super.new("arith_ramp", env);
      targets = '{-32768, 32767, 0, -1, 16384, -16384, 1, 32766};
      steps = '{32'h7FFF_FFFF, 32'h8000_0000, 1, -1, 32'h0001_0000, 32'hFFFF_0000};
    endfunction

    virtual function longint clock_limit();
      return 80000;
    endfunction

    task body();
      hce_tap_record record;
      longint        time_value;
      longint        chained;
      int            length;
      int            tap_a;
      int            tap_b;
      int            lane;
      int            ending;

      read_config();
      tones(1000);
      atten_both('h2000);
      capture(1);
      clocks(80);

      // Both taps enabled with a gain of zero
      for (int tap = 0; tap < 12; tap++) begin
        record = fixed_tap(at($urandom_range(40, 2), $urandom_range(16'hFFFF)), 0, 0, $urandom);
        stage(tap, record);
      end
      time_value = ensure_lead(plan(64, 0));
      commit_ok(time_value, 12'hFFF);

      // Lengths 1 to 4 ending on every lane, then long ramps, every other
      // one followed by a commit on its last sample
      chained = -1;
      for (int round = 0; round < 32; round++) begin
        tap_a = round % 12;
        tap_b = (round + 5) % 12;
        ending = (round / 4) % 4;
        wait_applied();
        if (round < 16) begin
          length = 1 + round % 4;
          time_value = plan(64 + 200, (ending - length) & 3);
        end else begin
          time_value = (chained >= 0) ? chained : plan(64 + 200, round % 4);
          lane = time_value % 4;
          length = $urandom_range(2400, 1200);
          length += (ending - lane - length) & 3;
        end
        record = ramp_tap(tap_a, time_value, targets[round % 8], targets[(round + 3) % 8], length);
        if (round % 3 == 2) begin
          record.load_phase = 1;
          record.phase = $urandom;
        end
        stage(tap_a, record);
        record = ramp_tap(tap_b, time_value, targets[(round + 1) % 8], targets[(round + 6) % 8],
                          length);
        record.step_i = steps[round % 6];
        record.step_q = steps[(round + 2) % 6];
        stage(tap_b, record);
        commit_exact(time_value, (12'd1 << tap_a) | (12'd1 << tap_b),
                     $sformatf("ramp round %0d", round));
        $display("ramp round %0d: taps %0d and %0d from sample %0d lane %0d, length %0d, end lane %0d",
                 round, tap_a, tap_b, time_value, time_value % 4, length,
                 (time_value + length) % 4);
        chained = (round >= 16 && round % 2 == 0) ? time_value + length : -1;
        if (chained < 0)
          until_output(time_value + length + 200);
        collect($sformatf("ramp round %0d", round));
      end

      // The whole gain range in one ramp of the largest length
      wait_applied();
      time_value = plan(64 + 200, $urandom_range(3));
      record = ramp_tap(0, time_value, -32768, -32768, 0);
      stage(0, record);
      commit_exact(time_value, 12'h001, "gain to -2.0");
      wait_applied();
      time_value = plan(64 + 200, $urandom_range(3));
      record = ramp_tap(0, time_value, 32767, 32767, 65535);
      stage(0, record);
      commit_exact(time_value, 12'h001, "longest ramp");
      until_output(time_value + 65535 + 200);
      collect("longest ramp");
      read_flags();
    endtask
  endclass

  // ==========================================================================
  // arith_noise: noise at its largest level beside the largest gains
  // ==========================================================================
  // At level 0xFFFFF the magnitude is limited to 2^23 - 1, so a positive
  // sample rounds to +32768 and saturates while a negative one gives
  // exactly -32768 without saturating. Taps at the largest gains then add
  // signal near and far beyond the rails, and the exponent is swept at the
  // largest mantissa.
  class hce_test_arith_noise extends hce_arith_test;
    localparam longint NoiseStart = 499;

    function new(hce_env env);
      super.new("arith_noise", env);
    endfunction

    virtual function longint clock_limit();
      return 40000;
    endfunction

    task level_both(bit [31:0] level);
      write_ok(hce_out_addr(0, HCE_OUT_NOISE_LEVEL), level);
      write_ok(hce_out_addr(1, HCE_OUT_NOISE_LEVEL), level);
    endtask

    task body();
      hce_tap_record record;
      longint        time_value;
      int            attens[4];

      read_config();
      capture(1);
      level_both(32'h000F_FFFF);
      until_clock(NoiseStart + env.latency + 100);
      reset_totals();
      collect("largest level alone");
      for (int port = 0; port < 2; port++)
        scoreboard.check(total[port].rail_high > 0 && total[port].rail_low > 0,
                         $sformatf("largest level: output %0d codes on both rails (%0d, %0d)",
                                   port, total[port].rail_high, total[port].rail_low));
      read_flags();

      // Largest gains against the largest level
      attens = '{'hFFFF, 'h0001, 'h0020, 'h4000};
      for (int combo = 0; combo < 4; combo++) begin
        if (combo % 2 == 0)
          constant_mirrored(2047, -2048);
        else
          pattern(3);
        for (int tap = 0; tap < 12; tap++) begin
          record = fixed_tap(at(10 + tap % 3, 0), (combo < 2) ? -32768 : 32767,
                             (combo % 2) ? -32768 : 32767, {combo[1:0], 30'h0});
          mirror(record);
          stage(tap, record);
        end
        wait_applied();
        time_value = ensure_lead(plan(64, combo));
        commit_ok(time_value, 12'hFFF);
        foreach (attens[index]) begin
          atten_both(attens[index]);
          clocks(50);
        end
        collect($sformatf("largest level and gains, combination %0d", combo));
        read_flags();
      end

      // One tap near half scale and every exponent at the largest mantissa
      for (int tap = 1; tap < 12; tap++)
        stage(tap, disabled_tap());
      record = fixed_tap(at(7, 'h8000), 8000, -4000, 32'h1000_0000);
      mirror(record);
      stage(0, record);
      tones(1500);
      wait_applied();
      commit_ok(ensure_lead(plan(64, 3)), 12'hFFF);
      atten_both('h8000);
      for (int exponent = 0; exponent < 16; exponent++) begin
        level_both({12'h000, 4'(exponent), 16'hFFFF});
        clocks(40);
      end

      // Smallest accepted level, two encodings
      level_both(32'h000C_0003);
      clocks(60);
      level_both(32'h0000_3000);
      clocks(60);
      collect("exponent sweep");
      read_flags();
    endtask
  endclass

  // ==========================================================================
  // arith_offsets: Array offsets at their limits at both clamp bounds
  // ==========================================================================
  // Rates drive the base delay into 0 and DMAX, where the offsets of 0,
  // 8.0 and above 8.0 take the integer delay up to 8,199. A second commit
  // loads only offsets on the sample where the clamps begin. The duplex
  // build ignores the offsets, so only the Array list runs this test.
  class hce_test_arith_offsets extends hce_arith_test;
    function new(hce_env env);
      super.new("arith_offsets", env);
    endfunction

    virtual function longint clock_limit();
      return 60000;
    endfunction

    function hce_tap_record offset_tap(longint delay, int rate, bit [19:0] offset0,
                                       bit [19:0] offset1, bit [15:0] poffset0,
                                       bit [15:0] poffset1, bit [31:0] phase);
      hce_tap_record record;
      record = fixed_tap(delay, random_gain(900, 1800), random_gain(0, 900), phase);
      record.rate = rate;
      record.load_offset = 1;
      record.offset0 = offset0;
      record.offset1 = offset1;
      record.poffset0 = poffset0;
      record.poffset1 = poffset1;
      return record;
    endfunction

    function hce_tap_record offsets_only(int tap, bit [19:0] offset0, bit [19:0] offset1,
                                         bit [15:0] poffset0, bit [15:0] poffset1);
      hce_tap_record record;
      record = partial_of(tap);
      record.load_offset = 1;
      record.offset0 = offset0;
      record.offset1 = offset1;
      record.poffset0 = poffset0;
      record.poffset1 = poffset1;
      return record;
    endfunction

    task body();
      hce_tap_record record;
      longint        time_value;
      longint        clamp_time;
      longint        steps;
      bit [19:0]     limits[6];
      bit [11:0]     bits;
      int            rate;

      limits = '{20'h0_0000, 20'h8_0000, 20'hF_FFFF, 20'h7_FFFF, 20'h8_0001, 20'h0_0001};
      read_config();
      tones(1500, 250000);
      capture(1);
      until_clock(ARITH_HISTORY);

      for (int round = 0; round < 4; round++) begin
        time_value = plan(64 + 500, round);
        steps = 4 * 500 + ((round - time_value) & 3);
        clamp_time = time_value + steps;
        for (int tap = 0; tap < 12; tap++) begin
          rate = (tap % 2) ? 32'h7FFF_FFFF : 32'h8000_0001;
          if (tap % 2)
            record = offset_tap(HCE_DMAX - steps * longint'(rate), rate,
                                limits[(tap + round) % 6], limits[(tap + round + 3) % 6],
                                16'hFFFF, 16'h8000, 32'hFFF7_FFFF);
          else
            record = offset_tap(steps * (-longint'(rate)), rate, limits[(tap + round) % 6],
                                limits[(tap + round + 2) % 6], 16'h0001, 16'hFFFF,
                                32'h0007_0000);
          stage(tap, record);
        end
        wait_applied();
        commit_exact(time_value, 12'hFFF, $sformatf("offset round %0d", round));
        for (int tap = 0; tap < 12; tap++)
          aim_delay(tap, clamp_time, (tap % 2) ? HCE_DMAX : 64'd0, "clamp bound");
        wait_applied();
        for (int tap = 0; tap < 12; tap++)
          stage(tap, offsets_only(tap, limits[(tap + round + 1) % 6], limits[(tap + round + 4) % 6],
                                  16'(tap * 16'h1555), 16'(16'hFFFF - tap)));
        commit_exact(clamp_time, 12'hFFF, $sformatf("offsets at the clamp, lane %0d",
                                                    clamp_time % 4));
        until_clock(clamp_time / 4 + 20);
        read_clamp(bits);
        scoreboard.check(bits == 12'hFFF,
                         $sformatf("offset round %0d: every tap at a clamp bound (CLAMP 0x%03h)",
                                   round, bits));
        until_output(clamp_time + 4 * 200);
        collect($sformatf("offsets at the clamps, round %0d", round));
        read_flags();
        clear_clamp();
      end
    endtask
  endclass

  // ==========================================================================
  // arith_random: constrained-random corner values
  // ==========================================================================
  // Every field of a tap record, the output settings and the input pattern
  // are drawn with most of their weight on the corners above.
  class hce_arith_corner;
    rand bit [12:0] whole;
    rand bit [15:0] mu;
    rand bit [23:0] low;
    rand bit [31:0] rate;
    rand bit [31:0] phase;
    rand bit [31:0] freq;
    rand bit [15:0] gain_i;
    rand bit [15:0] gain_q;
    rand bit [15:0] ramp;
    rand bit [2:0]  step_kind;
    rand bit [15:0] atten;
    rand bit [19:0] level;
    rand bit [2:0]  input_kind;

    constraint c_delay {
      whole dist {0 :/ 10, [1:15] :/ 15, [16:8190] :/ 55, 8191 :/ 20};
      mu dist {16'h0000 :/ 10, 16'h0001 :/ 5, 16'h7FFF :/ 5, 16'h8000 :/ 10, 16'h8001 :/ 5,
               16'hFFFE :/ 5, 16'hFFFF :/ 10, [16'h0002:16'hFFFD] :/ 50};
      low dist {24'h00_0000 :/ 30, 24'hFF_FFFF :/ 30, [24'h00_0001:24'hFF_FFFE] :/ 40};
    }
    constraint c_rate {
      rate dist {32'h0000_0000 :/ 20, 32'h0000_0001 :/ 5, 32'hFFFF_FFFF :/ 5,
                 32'h7FFF_FFFF :/ 10, 32'h8000_0000 :/ 10, 32'h0100_0000 :/ 5,
                 32'hFF00_0000 :/ 5, [32'h0000_0002:32'hFFFF_FFFE] :/ 40};
    }
    constraint c_phase {
      phase dist {32'h0000_0000 :/ 10, 32'hFFFF_FFFF :/ 5, 32'hFFF8_0000 :/ 10,
                  32'hFFF7_FFFF :/ 5, 32'h8000_0000 :/ 10, 32'h4000_0000 :/ 5,
                  [32'h0000_0001:32'hFFF7_FFFE] :/ 55};
      freq dist {32'h0000_0000 :/ 15, 32'h0000_0001 :/ 5, 32'hFFFF_FFFF :/ 5,
                 32'h4000_0000 :/ 10, 32'hC000_0000 :/ 5, 32'h8000_0000 :/ 10,
                 32'h7FFF_FFFF :/ 5, [32'h0000_0002:32'hFFFF_FFFE] :/ 45};
    }
    constraint c_gain {
      gain_i dist {16'h8000 :/ 15, 16'h7FFF :/ 15, 16'hFFFF :/ 5, 16'h0000 :/ 5,
                   16'h0001 :/ 5, [16'h0002:16'hFFFE] :/ 55};
      gain_q dist {16'h8000 :/ 15, 16'h7FFF :/ 15, 16'hFFFF :/ 5, 16'h0000 :/ 10,
                   16'h0001 :/ 5, [16'h0002:16'hFFFE] :/ 50};
      ramp dist {0 :/ 30, [1:8] :/ 30, [9:3000] :/ 40};
      step_kind dist {0 :/ 60, [1:7] :/ 40};
    }
    constraint c_output {
      atten dist {16'hFFFF :/ 10, 16'h8000 :/ 10, 16'h0001 :/ 10, 16'h0000 :/ 5,
                  [16'h0002:16'h00FF] :/ 30, [16'h0100:16'h0FFF] :/ 15,
                  [16'h1000:16'hFFFE] :/ 20};
      level dist {20'h0_0000 :/ 60, 20'hF_FFFF :/ 15, 20'hC_0003 :/ 5,
                  [20'h0_3000:20'hB_FFFF] :/ 20};
      input_kind < 6;
    }

    // A nonzero level below 3.0 LSB rms is refused, so such a draw takes
    // the largest mantissa of its exponent instead
    function void post_randomize();
      if (level != 0 && (longint'(level[15:0]) << level[19:16]) < 12288)
        level[15:0] = 16'hFFFF;
    endfunction
  endclass

  class hce_test_arith_random extends hce_arith_test;
    function new(hce_env env);
      super.new("arith_random", env);
    endfunction

    virtual function longint clock_limit();
      return 80000;
    endfunction

    function hce_tap_record corner_tap(int tap, longint time_value, hce_arith_corner corner);
      hce_tap_record record;
      int            extreme[6];
      extreme = '{32'h7FFF_FFFF, 32'h8000_0000, 1, -1, 32'h0001_0000, 32'hFFFF_0000};
      record = new();
      record.clear();
      record.load_delay = ($urandom_range(3) != 0);
      record.load_rate = ($urandom_range(3) != 0);
      record.load_phase = ($urandom_range(3) != 0);
      record.load_freq = ($urandom_range(3) != 0);
      record.load_gain = ($urandom_range(3) != 0);
      record.load_enable = 1;
      record.enable = ($urandom_range(7) != 0);
      record.load_offset = ($urandom_range(1) == 1);
      record.set_delay(at(corner.whole, corner.mu, corner.low));
      record.rate = corner.rate;
      record.phase = corner.phase;
      record.freq = corner.freq;
      record.gain_i = corner.gain_i;
      record.gain_q = corner.gain_q;
      record.ramp = corner.ramp;
      record.step_i = track[tap].ramp_step(time_value, 0, int'(shortint'(corner.gain_i)), corner.ramp);
      record.step_q = track[tap].ramp_step(time_value, 1, int'(shortint'(corner.gain_q)), corner.ramp);
      if (corner.step_kind != 0) begin
        record.step_i = extreme[corner.step_kind % 6];
        record.step_q = extreme[(corner.step_kind + 3) % 6];
      end
      record.offset0 = ($urandom_range(1) == 1) ? 20'h8_0000 : 20'($urandom);
      record.offset1 = ($urandom_range(1) == 1) ? 20'hF_FFFF : 20'($urandom);
      record.poffset0 = ($urandom_range(1) == 1) ? 16'hFFFF : 16'($urandom);
      record.poffset1 = 16'($urandom);
      return record;
    endfunction

    task body();
      hce_arith_corner corner;
      hce_tap_record   record;
      longint          time_value;
      bit [11:0]       mask;

      corner = new();
      read_config();
      capture(1);
      clocks(40);
      for (int round = 0; round < 14; round++) begin
        if (!corner.randomize())
          $fatal(1, "corner randomize failed");
        pattern(corner.input_kind);
        if (corner.input_kind == 4 && $urandom_range(1) == 1)
          tones(2047);
        for (int port = 0; port < 2; port++) begin
          if (!corner.randomize())
            $fatal(1, "corner randomize failed");
          write_ok(hce_out_addr(port, HCE_OUT_ATTEN), corner.atten);
          write_ok(hce_out_addr(port, HCE_OUT_NOISE_LEVEL), corner.level);
        end
        wait_applied();
        time_value = plan(64 + 500, $urandom_range(3));
        mask = (round == 0) ? 12'hFFF : 12'($urandom_range(12'hFFF, 1));
        for (int tap = 0; tap < 12; tap++) begin
          if (!mask[tap])
            continue;
          if (!corner.randomize())
            $fatal(1, "corner randomize failed");
          record = corner_tap(tap, time_value, corner);
          if (round == 0)
            record.load_all();
          stage(tap, record);
        end
        time_value = ensure_lead(time_value);
        commit_ok(time_value, mask);
        clocks($urandom_range(900, 200));
        collect($sformatf("random round %0d", round));
        read_flags();
      end
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================
  function automatic hce_test_base hce_make_arith_test(string name, hce_env env);
    hce_test_arith_farrow   arith_farrow;
    hce_test_arith_combiner arith_combiner;
    hce_test_arith_delay    arith_delay;
    hce_test_arith_phase    arith_phase;
    hce_test_arith_ramp     arith_ramp;
    hce_test_arith_noise    arith_noise;
    hce_test_arith_offsets  arith_offsets;
    hce_test_arith_random   arith_random;
    case (name)
      "arith_farrow": begin
        arith_farrow = new(env);
        return arith_farrow;
      end
      "arith_combiner": begin
        arith_combiner = new(env);
        return arith_combiner;
      end
      "arith_delay": begin
        arith_delay = new(env);
        return arith_delay;
      end
      "arith_phase": begin
        arith_phase = new(env);
        return arith_phase;
      end
      "arith_ramp": begin
        arith_ramp = new(env);
        return arith_ramp;
      end
      "arith_noise": begin
        arith_noise = new(env);
        return arith_noise;
      end
      "arith_offsets": begin
        arith_offsets = new(env);
        return arith_offsets;
      end
      "arith_random": begin
        arith_random = new(env);
        return arith_random;
      end
      default: return null;
    endcase
  endfunction

endpackage
