// ============================================================================
// tb_tap_ctrl_pkg.sv  Tap controller model, records and stimulus
// ============================================================================

package tb_tap_ctrl_pkg;

  `include "hce_params.vh"
  `include "hce_record.vh"

  localparam int TAPS = HCE_TAPS;
  localparam int LANES = HCE_LANES;
  localparam int OUTPUTS_MAX = 2;
  localparam int HISTORY = 64;
  localparam longint DELAY_MAX = (longint'(1) << HCE_DELAY_WIDTH) - 1;
  localparam longint SAMPLE = longint'(1) << HCE_DELAY_FRAC;
  localparam longint RATE_MIN = -(longint'(1) << 31);
  localparam longint RATE_MAX = (longint'(1) << 31) - 1;
  localparam longint LOW_SPAN = longint'(1) << (HCE_RATE_WIDTH + HCE_LANE_BITS);
  localparam longint NEVER = -(longint'(1) << 60);

  // ==========================================================================
  // Tap record as carried on the commit port
  // ==========================================================================
  typedef struct {
    bit ld_delay;
    bit ld_rate;
    bit ld_phase;
    bit ld_freq;
    bit ld_gain;
    bit ld_enable;
    bit ld_offset;
    bit enable;
    longint delay;
    longint rate;
    bit [31:0] phase;
    bit [31:0] freq;
    bit [15:0] gain_i;
    bit [15:0] gain_q;
    bit [31:0] step_i;
    bit [31:0] step_q;
    bit [15:0] ramp;
    bit [19:0] offset0;
    bit [19:0] offset1;
    bit [15:0] poffset0;
    bit [15:0] poffset1;
  } tap_record_t;

  function automatic bit [HCE_TF_WIDTH-1:0] pack_record(tap_record_t r);
    bit [HCE_TF_WIDTH-1:0] v = '0;
    v[HCE_TF_LOAD_LSB+HCE_C_LD_DELAY] = r.ld_delay;
    v[HCE_TF_LOAD_LSB+HCE_C_LD_RATE] = r.ld_rate;
    v[HCE_TF_LOAD_LSB+HCE_C_LD_PHASE] = r.ld_phase;
    v[HCE_TF_LOAD_LSB+HCE_C_LD_FREQ] = r.ld_freq;
    v[HCE_TF_LOAD_LSB+HCE_C_LD_GAIN] = r.ld_gain;
    v[HCE_TF_LOAD_LSB+HCE_C_LD_ENABLE] = r.ld_enable;
    v[HCE_TF_LOAD_LSB+HCE_C_LD_OFFSET] = r.ld_offset;
    v[HCE_TF_ENABLE_LSB] = r.enable;
    v[HCE_TF_DELAY_LSB+:HCE_DELAY_WIDTH] = r.delay[HCE_DELAY_WIDTH-1:0];
    v[HCE_TF_RATE_LSB+:32] = r.rate[31:0];
    v[HCE_TF_PHASE_LSB+:32] = r.phase;
    v[HCE_TF_FREQ_LSB+:32] = r.freq;
    v[HCE_TF_GAIN_I_LSB+:16] = r.gain_i;
    v[HCE_TF_GAIN_Q_LSB+:16] = r.gain_q;
    v[HCE_TF_STEP_I_LSB+:32] = r.step_i;
    v[HCE_TF_STEP_Q_LSB+:32] = r.step_q;
    v[HCE_TF_RAMP_LSB+:16] = r.ramp;
    v[HCE_TF_OFFSET0_LSB+:20] = r.offset0;
    v[HCE_TF_OFFSET1_LSB+:20] = r.offset1;
    v[HCE_TF_POFFSET0_LSB+:16] = r.poffset0;
    v[HCE_TF_POFFSET1_LSB+:16] = r.poffset1;
    return v;
  endfunction

  // One commit: time T = 4 * clock + lane, and the pending window start
  class commit_c;
    longint clock;
    int lane;
    longint start_edge;
    bit [TAPS-1:0] mask;
    tap_record_t rec[TAPS];
    string label;
  endclass

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Written from the signal path of the interface specification. Delay and
  // phase follow its per-clock state, and the gain is evaluated per sample
  // from the last gain load.
  class tap_model;
    string name;
    int outputs;
    int window;

    longint acc[TAPS];
    longint rate[TAPS];
    bit [31:0] phase[TAPS];
    bit [31:0] freq[TAPS];
    bit enable[TAPS];
    longint offset[TAPS][OUTPUTS_MAX];
    bit [15:0] poffset[TAPS][OUTPUTS_MAX];
    longint seg_time[TAPS][2];
    longint seg_ramp[TAPS][2];
    bit [31:0] seg_start[TAPS][2];
    bit [31:0] seg_step[TAPS][2];
    bit [15:0] seg_target[TAPS][2];
    longint row_prev[TAPS];
    longint trig[1025];

    // Expected values by clock modulo HISTORY
    longint exp_row[HISTORY][TAPS];
    bit exp_clamp[HISTORY][TAPS];
    bit exp_sel[HISTORY][TAPS][LANES];
    longint exp_start[HISTORY][OUTPUTS_MAX][TAPS][LANES];
    int exp_n[HISTORY][OUTPUTS_MAX][TAPS][LANES];
    int exp_mu[HISTORY][OUTPUTS_MAX][TAPS][LANES];
    int exp_offset[HISTORY][OUTPUTS_MAX][TAPS][LANES];
    int exp_coef_i[HISTORY][OUTPUTS_MAX][TAPS][LANES];
    int exp_coef_q[HISTORY][OUTPUTS_MAX][TAPS][LANES];

    // Statistics
    int clamp_clocks;
    int restarts;
    int bound_loads;
    int n_max;
    int offset_max;
    int spread_max;
    int ramps_cut;
    bit angle_seen[4096];

    function new(string name, int outputs, int window);
      real pi = 3.14159265358979323846;
      this.name = name;
      this.outputs = outputs;
      this.window = window;
      for (int t = 0; t < TAPS; t++) begin
        acc[t] = 0;
        rate[t] = 0;
        phase[t] = 0;
        freq[t] = 0;
        enable[t] = 0;
        row_prev[t] = 0;
        for (int o = 0; o < OUTPUTS_MAX; o++) begin
          offset[t][o]  = 0;
          poffset[t][o] = 0;
        end
        for (int c = 0; c < 2; c++) begin
          seg_time[t][c]   = NEVER;
          seg_ramp[t][c]   = 0;
          seg_start[t][c]  = 0;
          seg_step[t][c]   = 0;
          seg_target[t][c] = 0;
        end
      end
      for (int i = 0; i <= 1024; i++) begin
        trig[i] = longint'($floor(65536.0 * $sin(pi * i / 2048.0) + 0.5));
      end
    endfunction

    static function longint clampd(longint x);
      if (x < 0) return 0;
      if (x > DELAY_MAX) return DELAY_MAX;
      return x;
    endfunction

    static function bit outside(longint x);
      return (x < 0) || (x > DELAY_MAX);
    endfunction

    // G(s) of one component
    function bit [31:0] gain_at(int t, int c, longint s);
      if (s < seg_time[t][c] + seg_ramp[t][c]) begin
        longint delta = (s - seg_time[t][c]) * longint'($signed(seg_step[t][c]));
        return seg_start[t][c] + delta[31:0];
      end
      return {seg_target[t][c], 16'h0000};
    endfunction

    function void trig_pair(bit [31:0] angle_phase, output longint cosine, output longint sine);
      longint a = ((longint'(angle_phase) + (longint'(1) << 19)) >> 20) & 4095;
      int q = int'(a >> 10);
      int i = int'(a & 1023);
      longint s = trig[i];
      longint c = trig[1024-i];
      angle_seen[a] = 1;
      case (q)
        0: begin
          cosine = c;
          sine   = s;
        end
        1: begin
          cosine = -s;
          sine   = c;
        end
        2: begin
          cosine = -c;
          sine   = -s;
        end
        default: begin
          cosine = s;
          sine   = -c;
        end
      endcase
    endfunction

    // Start of the window of one lane, w(W - 1) = x(s - n + H - W + 1)
    function longint window_start(longint s, longint delay, longint offset_value);
      longint position = delay + (offset_value << 24);
      return s - (position >> HCE_DELAY_FRAC) - window / 2;
    endfunction

    function void check_cover(string what, int t, longint m, longint row, longint start);
      if (start < 8 * row || start + window - 1 > 8 * row + 63) begin
        $fatal(1, "%s model: tap %0d clock %0d: %s window at %0d outside block row %0d", name, t,
               m, what, start, row);
      end
    endfunction

    // ------------------------------------------------------------------------
    // One output clock
    // ------------------------------------------------------------------------
    function void step(longint m, commit_c c);
      int slot = int'(m & (HISTORY - 1));
      for (int t = 0; t < TAPS; t++) begin
        bit committed = (c != null) && c.mask[t];
        int j = committed ? c.lane : LANES;
        tap_record_t r;
        longint d[LANES];
        bit [31:0] p[LANES];
        bit en[LANES];
        longint lane_offset[LANES][OUTPUTS_MAX];
        bit [15:0] lane_poffset[LANES][OUTPUTS_MAX];
        bit [31:0] g[LANES][2];
        bit clamp = 0;
        longint sum;
        longint start[OUTPUTS_MAX][LANES];
        int first;
        longint row;
        longint lowest;

        if (committed) r = c.rec[t];

        // Lanes on the old set
        for (int k = 0; k < LANES; k++) begin
          if (k < j) begin
            sum = acc[t] + k * rate[t];
            clamp |= outside(sum);
            d[k]  = clampd(sum);
            p[k]  = phase[t] + k * freq[t];
            en[k] = enable[t];
            for (int o = 0; o < OUTPUTS_MAX; o++) begin
              lane_offset[k][o]  = offset[t][o];
              lane_poffset[k][o] = poffset[t][o];
            end
          end
        end

        if (!committed) begin
          sum = acc[t] + 4 * rate[t];
          clamp |= outside(sum);
          acc[t]   = clampd(sum);
          phase[t] = phase[t] + 4 * freq[t];
        end else begin
          longint base;
          longint next_rate;
          bit [31:0] base_phase;
          bit [31:0] next_freq;
          if (r.ld_delay) begin
            base = r.delay;
            if (r.delay == 0 || r.delay == DELAY_MAX) bound_loads++;
          end else begin
            sum = acc[t] + j * rate[t];
            clamp |= outside(sum);
            if (outside(sum)) restarts++;
            base = clampd(sum);
          end
          next_rate  = r.ld_rate ? r.rate : rate[t];
          base_phase = r.ld_phase ? r.phase : phase[t] + j * freq[t];
          next_freq  = r.ld_freq ? r.freq : freq[t];
          if (r.ld_enable) enable[t] = r.enable;
          if (r.ld_offset && outputs == 2) begin
            offset[t][0]  = (r.offset0 > 20'h80000) ? 20'h80000 : r.offset0;
            offset[t][1]  = (r.offset1 > 20'h80000) ? 20'h80000 : r.offset1;
            poffset[t][0] = r.poffset0;
            poffset[t][1] = r.poffset1;
          end
          for (int k = j; k < LANES; k++) begin
            sum = base + (k - j) * next_rate;
            clamp |= outside(sum);
            d[k]  = clampd(sum);
            p[k]  = base_phase + (k - j) * next_freq;
            en[k] = enable[t];
            for (int o = 0; o < OUTPUTS_MAX; o++) begin
              lane_offset[k][o]  = offset[t][o];
              lane_poffset[k][o] = poffset[t][o];
            end
          end
          sum = base + (4 - j) * next_rate;
          clamp |= outside(sum);
          acc[t]   = clampd(sum);
          rate[t]  = next_rate;
          phase[t] = base_phase + (4 - j) * next_freq;
          freq[t]  = next_freq;
        end

        // Gain per sample, switching segments at the commit sample
        for (int k = 0; k < LANES; k++) begin
          longint s = 4 * m + k;
          if (committed && r.ld_gain && k == j) begin
            for (int comp = 0; comp < 2; comp++) begin
              bit [31:0] start_value = gain_at(t, comp, s);
              if (s < seg_time[t][comp] + seg_ramp[t][comp]) ramps_cut++;
              seg_start[t][comp]  = start_value;
              seg_time[t][comp]   = s;
              seg_ramp[t][comp]   = r.ramp;
              seg_step[t][comp]   = comp ? r.step_q : r.step_i;
              seg_target[t][comp] = comp ? r.gain_q : r.gain_i;
            end
          end
          g[k][0] = gain_at(t, 0, s);
          g[k][1] = gain_at(t, 1, s);
        end

        // Per output values
        for (int o = 0; o < outputs; o++) begin
          for (int k = 0; k < LANES; k++) begin
            longint position = d[k] + (lane_offset[k][o] << 24);
            longint cosine;
            longint sine;
            longint gi = longint'($signed(g[k][0][31:16]));
            longint gq = longint'($signed(g[k][1][31:16]));
            bit [31:0] angle_phase = p[k] + {lane_poffset[k][o], 16'h0000};
            exp_n[slot][o][t][k] = int'(position >> HCE_DELAY_FRAC);
            exp_mu[slot][o][t][k] = int'((position >> 24) & 16'hffff);
            start[o][k] = window_start(4 * m + k, d[k], lane_offset[k][o]);
            exp_start[slot][o][t][k] = start[o][k];
            if (exp_n[slot][o][t][k] > n_max) n_max = exp_n[slot][o][t][k];
            trig_pair(angle_phase, cosine, sine);
            if (en[k]) begin
              exp_coef_i[slot][o][t][k] = int'((gi * cosine - gq * sine + 32768) >>> 16);
              exp_coef_q[slot][o][t][k] = int'((gi * sine + gq * cosine + 32768) >>> 16);
            end else begin
              exp_coef_i[slot][o][t][k] = 0;
              exp_coef_q[slot][o][t][k] = 0;
            end
          end
        end

        // Block row from the first lane of the set in effect at the end
        first  = committed ? j : 0;
        lowest = start[0][first];
        for (int o = 1; o < outputs; o++) if (start[o][first] < lowest) lowest = start[o][first];
        row = lowest >>> 3;
        exp_row[slot][t] = row;
        exp_clamp[slot][t] = clamp;
        if (clamp) clamp_clocks++;

        for (int k = 0; k < LANES; k++) begin
          exp_sel[slot][t][k] = (k < first);
          for (int o = 0; o < outputs; o++) begin
            longint block = (k < first) ? row_prev[t] : row;
            int spread = int'(start[o][k] - lowest);
            exp_offset[slot][o][t][k] = int'(start[o][k] - 8 * block);
            if (exp_offset[slot][o][t][k] > offset_max) offset_max = exp_offset[slot][o][t][k];
            if (k >= first && spread > spread_max) spread_max = spread;
            check_cover((k < first) ? "previous-set" : "current", t, m, block, start[o][k]);
          end
        end

        // The block must also hold the next clock under the same set
        for (int k = 0; k < LANES; k++) begin
          longint next_delay = clampd(acc[t] + k * rate[t]);
          for (int o = 0; o < outputs; o++) begin
            check_cover("next-clock", t, m, row, window_start(
                        4 * (m + 1) + k, next_delay, offset[t][o]));
          end
        end
        row_prev[t] = row;
      end
    endfunction
  endclass

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  class stimulus;
    localparam int DIRECTED_STEPS = 26 * 4;
    int random_commits;
    int step_index;
    int random_done;
    longint last_time;
    bit [TAPS-1:0] full_mask = '1;

    // Without directed steps the run starts with random commits at once
    function new(int random_commits, bit directed_steps);
      this.random_commits = random_commits;
      step_index = directed_steps ? 0 : DIRECTED_STEPS;
      random_done = 0;
      last_time = -64;
    endfunction

    // Unloaded fields carry noise, which the controller must ignore
    function tap_record_t noise_record();
      tap_record_t r;
      r.ld_delay = 0;
      r.ld_rate = 0;
      r.ld_phase = 0;
      r.ld_freq = 0;
      r.ld_gain = 0;
      r.ld_enable = 0;
      r.ld_offset = 0;
      r.enable = 1'($urandom);
      r.delay = {$urandom, $urandom} & DELAY_MAX;
      r.rate = longint'($signed($urandom));
      r.phase = $urandom;
      r.freq = $urandom;
      r.gain_i = 16'($urandom);
      r.gain_q = 16'($urandom);
      r.step_i = $urandom;
      r.step_q = $urandom;
      r.ramp = 16'($urandom);
      r.offset0 = 20'($urandom);
      r.offset1 = 20'($urandom);
      r.poffset0 = 16'($urandom);
      r.poffset1 = 16'($urandom);
      return r;
    endfunction

    function longint pick_delay();
      case ($urandom_range(
          0, 9
      ))
        0: return 0;
        1: return DELAY_MAX;
        2: return longint'($urandom_range(0, 1 << 20)) << 20;
        3: return DELAY_MAX - (longint'($urandom_range(0, 1 << 20)) << 20);
        4: return longint'($urandom_range(0, 16)) * SAMPLE;
        default: return {$urandom, $urandom} & DELAY_MAX;
      endcase
    endfunction

    function longint pick_rate();
      case ($urandom_range(
          0, 9
      ))
        0: return RATE_MIN;
        1: return RATE_MAX;
        2: return 0;
        3: return longint'($urandom_range(0, 64)) - 32;
        4: return longint'($signed($urandom)) >>> 8;
        default: return longint'($signed($urandom));
      endcase
    endfunction

    function bit [19:0] pick_offset();
      case ($urandom_range(
          0, 5
      ))
        0: return 20'h00000;
        1: return 20'h80000;
        2: return 20'h80000 + 20'($urandom_range(1, 20'h7ffff));
        default: return 20'($urandom_range(0, 20'h80000));
      endcase
    endfunction

    function bit [15:0] pick_ramp();
      case ($urandom_range(
          0, 9
      ))
        0: return 0;
        1: return 1;
        2: return 16'($urandom_range(2, 5));
        3: return 16'hffff;
        4: return 16'($urandom_range(1000, 3000));
        default: return 16'($urandom_range(6, 400));
      endcase
    endfunction

    function void gain_load(ref tap_record_t r, input bit [15:0] ramp);
      r.ld_gain = 1;
      r.gain_i  = 16'($urandom);
      r.gain_q  = 16'($urandom);
      if ($urandom_range(0, 4) == 0) begin
        r.gain_i = ($urandom_range(0, 1)) ? 16'h8000 : 16'h7fff;
        r.gain_q = ($urandom_range(0, 1)) ? 16'h8000 : 16'h7fff;
      end
      r.ramp = ramp;
      // A step that ends near the target from anywhere, or any step at all
      if ($urandom_range(0, 1) && ramp != 0) begin
        r.step_i = 32'(longint'($signed({r.gain_i, 16'h0000})) / ramp);
        r.step_q = 32'(-longint'($signed({r.gain_q, 16'h0000})) / ramp);
      end else begin
        r.step_i = $urandom;
        r.step_q = $urandom;
      end
    endfunction

    function tap_record_t random_record();
      tap_record_t r = noise_record();
      r.ld_delay  = ($urandom_range(0, 2) == 0);
      r.ld_rate   = ($urandom_range(0, 2) == 0);
      r.ld_phase  = ($urandom_range(0, 3) == 0);
      r.ld_freq   = ($urandom_range(0, 3) == 0);
      r.ld_enable = ($urandom_range(0, 4) == 0);
      r.ld_offset = ($urandom_range(0, 3) == 0);
      if (r.ld_delay) r.delay = pick_delay();
      if (r.ld_rate) r.rate = pick_rate();
      if ($urandom_range(0, 2) == 0) gain_load(r, pick_ramp());
      if (r.ld_offset) begin
        r.offset0 = pick_offset();
        r.offset1 = pick_offset();
      end
      if (r.ld_freq && $urandom_range(0, 1)) r.freq = 32'($signed($urandom) >>> 12);
      return r;
    endfunction

    function commit_c make(int gap, int lane, bit [TAPS-1:0] mask, string label);
      commit_c c = new();
      c.lane  = lane;
      c.mask  = mask;
      c.label = label;
      c.clock = (last_time + gap - lane + 3) >>> 2;
      for (int t = 0; t < TAPS; t++) c.rec[t] = noise_record();
      return c;
    endfunction

    // ------------------------------------------------------------------------
    // Directed steps, then random commits
    // ------------------------------------------------------------------------
    function commit_c directed(int index);
      commit_c c;
      int group = index / 4;
      int lane = index % 4;
      case (group)
        // Every field loaded
        0: begin
          if (lane != 0) return null;
          c = make(64, 0, full_mask, "setup");
          foreach (c.rec[t]) begin
            c.rec[t].ld_delay = 1;
            c.rec[t].delay = (longint'(20 + 650 * t) * SAMPLE) + ($urandom & 32'hffff_ffff);
            c.rec[t].ld_rate = 1;
            c.rec[t].rate = longint'($signed($urandom)) >>> 6;
            c.rec[t].ld_phase = 1;
            c.rec[t].ld_freq = 1;
            c.rec[t].ld_enable = 1;
            c.rec[t].enable = 1;
            c.rec[t].ld_offset = 1;
            c.rec[t].offset0 = pick_offset();
            c.rec[t].offset1 = pick_offset();
            gain_load(c.rec[t], 0);
          end
        end
        // Delay and rate loads in each lane
        1, 2: begin
          c = make(64, lane, full_mask, "delay load");
          foreach (c.rec[t]) begin
            c.rec[t].ld_delay = 1;
            c.rec[t].delay = pick_delay();
            c.rec[t].ld_rate = (group == 1);
            c.rec[t].rate = pick_rate();
          end
        end
        // Rate only
        3, 4: begin
          c = make(64 + $urandom_range(0, 40), lane, full_mask, "rate only");
          foreach (c.rec[t]) begin
            c.rec[t].ld_rate = 1;
            c.rec[t].rate = pick_rate();
          end
        end
        // Frequency only
        5: begin
          c = make(64, lane, full_mask, "frequency only");
          foreach (c.rec[t]) c.rec[t].ld_freq = 1;
        end
        // Phase only
        6: begin
          c = make(64, lane, full_mask, "phase only");
          foreach (c.rec[t]) c.rec[t].ld_phase = 1;
        end
        // Gain only, then a second load inside the ramp
        7, 8: begin
          bit [15:0] ramps[12] = '{0, 1, 2, 3, 4, 5, 7, 100, 1000, 16'hffff, 64, 65};
          c = make(64, lane, full_mask, "gain only");
          foreach (c.rec[t]) gain_load(c.rec[t], ramps[(t+lane)%12]);
        end
        // Enable in each lane
        9: begin
          c = make(64, lane, full_mask, "enable");
          foreach (c.rec[t]) begin
            c.rec[t].ld_enable = 1;
            c.rec[t].enable = (t + lane) % 3 != 0;
          end
        end
        // Array offsets in each lane, ignored by the Duplex build
        10: begin
          c = make(64, lane, full_mask, "offsets");
          foreach (c.rec[t]) begin
            c.rec[t].ld_offset = 1;
            c.rec[t].offset0   = pick_offset();
            c.rec[t].offset1   = pick_offset();
          end
        end
        // Delay 4,000, then delay 0 at rate -2^31 in lane j, and the mirror
        11, 12, 13, 14: begin
          int pair = index - 44;
          bit top = (pair >= 8);
          int bound_lane = (pair % 8) / 2;
          if (pair % 2 == 0) begin
            c = make(64, $urandom_range(0, 3), full_mask, "near bound");
            foreach (c.rec[t]) begin
              c.rec[t].ld_delay = 1;
              c.rec[t].ld_rate = 1;
              c.rec[t].rate = 0;
              c.rec[t].delay = top ? DELAY_MAX - 4000 * SAMPLE : 4000 * SAMPLE;
              if (t >= 8) c.rec[t].delay = top ? DELAY_MAX - SAMPLE : 3 * SAMPLE / 2;
            end
          end else begin
            c = make(64, bound_lane, full_mask, "load at bound");
            foreach (c.rec[t]) begin
              c.rec[t].ld_delay = 1;
              c.rec[t].ld_rate = 1;
              c.rec[t].delay = top ? DELAY_MAX : 0;
              c.rec[t].rate = top ? RATE_MAX : RATE_MIN;
              if (t % 3 == 1) c.rec[t].delay = top ? DELAY_MAX - 1 : 1;
              if (t % 3 == 2) c.rec[t].delay = top ? DELAY_MAX - 3 * RATE_MAX : 3 * RATE_MAX;
            end
          end
        end
        // Ramp into both bounds, sit there, and come back
        15: begin
          if (lane != 0) return null;
          c = make(64, 1, full_mask, "ramp to bounds");
          foreach (c.rec[t]) begin
            c.rec[t].ld_delay = 1;
            c.rec[t].ld_rate = 1;
            c.rec[t].delay = (t % 2) ? 40 * 4 * RATE_MAX : DELAY_MAX - 40 * 4 * RATE_MAX;
            c.rec[t].rate = (t % 2) ? RATE_MIN : RATE_MAX;
          end
        end
        16: begin
          c = make(64 * 4 + 7, lane, full_mask, "rate while clamped");
          foreach (c.rec[t]) begin
            c.rec[t].ld_rate = (lane != 1);
            c.rec[t].rate = (t % 2) ? RATE_MIN + 5 : RATE_MAX - 5;
            c.rec[t].ld_freq = (lane == 1);
          end
        end
        17: begin
          c = make(64 * 5, lane, full_mask, "leave bound");
          foreach (c.rec[t]) begin
            c.rec[t].ld_rate = 1;
            c.rec[t].rate = (t % 2) ? RATE_MAX : RATE_MIN;
            if (lane == 3) c.rec[t].rate = (t % 2) ? RATE_MIN : RATE_MAX;
          end
        end
        // Carry and borrow out of the low 34 bits in lane 3
        18: begin
          c = make(64, lane, full_mask, "lane 3 carry");
          foreach (c.rec[t]) begin
            longint step = (t % 2) ? RATE_MAX - t : RATE_MIN + t;
            longint reach = (lane < 3) ? (3 - lane) * step - step / 2 : step / 2;
            longint high = longint'($urandom_range(1, (1 << 19) - 2)) * LOW_SPAN;
            c.rec[t].ld_delay = 1;
            c.rec[t].ld_rate = 1;
            c.rec[t].rate = step;
            c.rec[t].delay = high - reach;
          end
        end
        // Commits 64 samples apart with every kind of load
        19, 20, 21: begin
          c = make(64, $urandom_range(0, 3), full_mask, "burst");
          foreach (c.rec[t]) c.rec[t] = random_record();
        end
        // Masks
        22: begin
          bit [TAPS-1:0] masks[4] = '{12'h000, 12'h001, 12'h800, 12'h5a5};
          c = make(64, lane, masks[lane], "mask");
          foreach (c.rec[t]) c.rec[t] = random_record();
        end
        // Largest delay and window spread
        23: begin
          c = make(64, lane, full_mask, "spread");
          foreach (c.rec[t]) begin
            c.rec[t].ld_delay = 1;
            c.rec[t].ld_rate = 1;
            c.rec[t].ld_offset = 1;
            c.rec[t].delay = (t < 4) ? DELAY_MAX : pick_delay();
            c.rec[t].rate = (t % 2) ? RATE_MIN : RATE_MAX;
            c.rec[t].offset0 = (t % 3 == 0) ? 20'h80000 : 20'h00000;
            c.rec[t].offset1 = (t % 3 == 0) ? 20'h00000 : 20'h80000;
          end
        end
        // Phase sweep over every table entry at full gain
        24: begin
          if (lane != 0) return null;
          c = make(64, 2, full_mask, "phase sweep");
          foreach (c.rec[t]) begin
            c.rec[t].ld_freq = 1;
            c.rec[t].freq = (t % 2) ? 32'h0010_0000 : 32'hfff0_0000;
            c.rec[t].ld_phase = 1;
            c.rec[t].ld_enable = 1;
            c.rec[t].enable = 1;
            gain_load(c.rec[t], 0);
            c.rec[t].gain_i = (t % 4 < 2) ? 16'h8000 : 16'h7fff;
            c.rec[t].gain_q = (t % 4 == 1 || t % 4 == 2) ? 16'h8000 : 16'h7fff;
          end
        end
        25: begin
          if (lane != 0) return null;
          c = make(4 * 1100, 0, 12'h001, "sweep end");
        end
        default: return null;
      endcase
      return c;
    endfunction

    function commit_c next(longint edge_now);
      commit_c c = null;
      while (c == null && step_index < DIRECTED_STEPS) begin
        c = directed(step_index);
        step_index++;
      end
      if (c == null) begin
        int gap;
        int lane = $urandom_range(0, 3);
        bit [TAPS-1:0] mask;
        if (random_done >= random_commits) return null;
        random_done++;
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2: gap = 64;
          3, 4, 5, 6, 7: gap = $urandom_range(65, 200);
          default: gap = $urandom_range(200, 1200);
        endcase
        case ($urandom_range(
            0, 19
        ))
          0: mask = '0;
          1: mask = TAPS'(1) << $urandom_range(0, TAPS - 1);
          2, 3, 4, 5, 6, 7, 8, 9: mask = TAPS'($urandom);
          default: mask = full_mask;
        endcase
        c = make(gap, lane, mask, "random");
        foreach (c.rec[t]) c.rec[t] = random_record();
      end

      // Push the commit out until its record can be pending 8 clocks
      while (c.clock < edge_now + 6) c.clock++;
      c.start_edge = c.clock - 6 - (($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 8));
      if (c.start_edge < edge_now) c.start_edge = edge_now;
      last_time = 4 * c.clock + c.lane;
      return c;
    endfunction
  endclass

endpackage
