// ============================================================================
// hce_tests_host.sv  Register, commit and reset tests of the duplex top
// ============================================================================

`timescale 1ps/1ps

package hce_tests_host_pkg;

  import hce_tb_pkg::*;
  import hce_tests_play_pkg::*;

  `include "hce_params.vh"
  `include "hce_record.vh"
  `include "hce_regmap.vh"

  localparam bit [1:0] HCE_OKAY   = 2'b00;
  localparam bit [1:0] HCE_SLVERR = 2'b10;

  // ==========================================================================
  // Shared steps
  // ==========================================================================
  virtual class hce_host_test extends hce_test_base;
    int unsigned boundary_delay;

    function new(string name, hce_env env);
      super.new(name, env);
    endfunction

    task status(output bit [31:0] value);
      read_data(HCE_REG_STATUS, value);
    endtask

    task clear_status();
      write_ok(HCE_REG_STATUS, 32'hFFFF_FFFF);
    endtask

    task expect_status(int bit_index, bit expected, string what);
      bit [31:0] value;
      status(value);
      scoreboard.check(value[bit_index] == expected,
                       $sformatf("%s: STATUS bit %0d is %0d", what, bit_index, value[bit_index]));
    endtask

    // COMMIT_CTRL written so that it is accepted at clock target_k. The
    // master needs two clocks from the request to the first valid edge, and
    // boundary_delay holds the extra clocks the block took last time.
    task control_at(longint target_k, bit [31:0] data, output hce_axi_item item);
      longint push_k;
      until_clock(target_k - 2 - boundary_delay);
      push_k = now();
      item = env.axi.push_write(HCE_REG_COMMIT_CTRL, data, 4'hF, 1);
      wait_item(item);
      if (!item.abandoned && item.accept_k >= push_k + 2)
        boundary_delay = item.accept_k - push_k - 2;
    endtask

    task write_time(longint time_value);
      write_ok(HCE_REG_COMMIT_LO, time_value[31:0]);
      write_ok(HCE_REG_COMMIT_HI, time_value[63:32]);
    endtask

    function hce_tap_record random_record(int gain_limit);
      hce_tap_record record;
      record = new();
      record.gain_limit = gain_limit;
      if (!record.randomize())
        $fatal(1, "record randomize failed");
      return record;
    endfunction
  endclass

  // ==========================================================================
  // commit_late: commits in the past and at the lead boundary
  // ==========================================================================
  class hce_test_commit_late extends hce_host_test;
    function new(hce_env env);
      super.new("commit_late", env);
    endfunction

    task body();
      hce_tap_record record;
      hce_axi_item   item;
      longint        times[$];
      longint        time_value;
      longint        target_k;
      longint        difference;
      int            targets[$];
      int            hits[int];
      int            nonzero;

      read_config();
      random_tones(0);
      random_tones(1);
      clocks(120);

      // Times in the past, never applied
      capture(1);
      record = fixed_tap(mu_delay(12, 0, 0), 8000, 0);
      stage(0, record);
      times = '{0, 4 * now() - 4, 4 * now() - 300, 4 * now() + 20, 4 * now() + 63};
      foreach (times[index]) begin
        commit(times[index], 12'h001, item);
        scoreboard.check(item.resp == HCE_SLVERR,
                         $sformatf("commit at %0d accepted at clock %0d refused", times[index],
                                   item.accept_k));
        expect_status(HCE_ST_LATE, 1, "late commit");
        expect_status(HCE_ST_COMMIT, 0, "late commit");
        clear_status();
        expect_status(HCE_ST_LATE, 0, "LATE cleared");
      end
      clocks(env.latency + 40);
      for (int port = 0; port < 2; port++)
        for (int index = 0; index < env.dac.captured[port].size(); index++)
          for (int lane = 0; lane < 4; lane++)
            if (env.dac.captured[port][index].i[lane] != 0 || env.dac.captured[port][index].q[lane] != 0)
              nonzero++;
      scoreboard.check(nonzero == 0, $sformatf("late commits changed %0d output samples", nonzero));
      capture(0);

      // Lead boundary, T - 4k of exactly COMMIT_LEAD and one sample less
      targets = '{commit_lead, commit_lead - 1, commit_lead + 1, commit_lead - 2, commit_lead,
                  commit_lead - 1, commit_lead + 2, commit_lead - 3};
      foreach (targets[index]) begin
        for (int attempt = 0; attempt < 4; attempt++) begin
          record = fixed_tap(mu_delay($urandom_range(100), $urandom_range(16'hFFFF)),
                             random_gain(2000, 8000), random_gain(0, 3000), $urandom);
          stage(index % 4, record);
          target_k = now() + 40;
          time_value = 4 * target_k + targets[index];
          write_time(time_value);
          control_at(target_k, 32'd1 << (index % 4), item);
          difference = time_value - 4 * item.accept_k;
          $display("commit at %0d accepted at clock %0d, %0d samples ahead, response %0d",
                   time_value, item.accept_k, difference, item.resp);
          if (difference >= commit_lead) begin
            scoreboard.check(item.resp == HCE_OKAY,
                             $sformatf("commit %0d samples ahead accepted", difference));
            if (item.resp == HCE_OKAY)
              apply_commit(time_value, 12'd1 << (index % 4));
            until_clock(time_value / 4 + 8);
            expect_status(HCE_ST_COMMIT, 1, "commit at the lead");
            expect_status(HCE_ST_LATE, 0, "commit at the lead");
          end else begin
            scoreboard.check(item.resp == HCE_SLVERR,
                             $sformatf("commit %0d samples ahead refused", difference));
            expect_status(HCE_ST_LATE, 1, "commit inside the lead");
            until_clock(time_value / 4 + 8);
            expect_status(HCE_ST_COMMIT, 0, "commit inside the lead");
          end
          clear_status();
          if (difference == targets[index]) begin
            hits[targets[index]] = 1;
            break;
          end
        end
      end
      scoreboard.check(hits.exists(commit_lead), "a commit placed exactly COMMIT_LEAD ahead");
      scoreboard.check(hits.exists(commit_lead - 1), "a commit placed COMMIT_LEAD - 1 ahead");
    endtask
  endclass

  // ==========================================================================
  // busy_cancel: refusal while pending, cancel outside and inside the lead
  // ==========================================================================
  class hce_test_busy_cancel extends hce_host_test;
    function new(hce_env env);
      super.new("busy_cancel", env);
    endfunction

    task expect_pending(bit expected, string what);
      bit [31:0] value;
      read_data(HCE_REG_SEQ_STATE, value);
      scoreboard.check(value[HCE_SEQ_PENDING] == expected,
                       $sformatf("%s: SEQ_STATE pending is %0d", what, value[HCE_SEQ_PENDING]));
    endtask

    task body();
      hce_tap_record record;
      hce_axi_item   item;
      longint        first_time;
      longint        time_value;
      longint        target_k;
      longint        difference;
      int            hits[int];
      int            targets[$];

      read_config();
      random_tones(0, 200000);
      random_tones(1, 200000);
      capture(1);
      clocks(100);

      // Second commit while one is pending
      stage(0, fixed_tap(mu_delay($urandom_range(200), 0), 6000, 1000, $urandom));
      first_time = plan(200, $urandom_range(3));
      commit_ok(first_time, 12'h001);
      expect_pending(1, "commit pending");
      stage(1, fixed_tap(mu_delay($urandom_range(200), 0), -5000, 2000, $urandom));
      commit(first_time + 40, 12'h002, item);
      scoreboard.check(item.resp == HCE_SLVERR, "commit while pending refused");
      expect_status(HCE_ST_BUSY, 1, "commit while pending");
      expect_status(HCE_ST_LATE, 0, "commit while pending");
      until_clock(first_time / 4 + 8);
      expect_pending(0, "pending commit applied");
      expect_status(HCE_ST_COMMIT, 1, "pending commit applied");
      ideal_window(first_time - 100, first_time + 400, "pending commit kept through BUSY");
      clear_status();

      // Cancel well outside the lead
      time_value = plan(300, $urandom_range(3));
      commit_ok(time_value, 12'h002);
      clocks($urandom_range(100, 10));
      write(HCE_REG_COMMIT_CTRL, 32'h8000_0000, item);
      scoreboard.check(item.resp == HCE_OKAY, "cancel gives OKAY");
      scoreboard.check(time_value >= 4 * item.accept_k + commit_lead, "cancel outside the lead");
      revert_commit(12'h002);
      expect_pending(0, "cancelled");
      until_clock(time_value / 4 + 8);
      expect_status(HCE_ST_COMMIT, 0, "cancelled commit");
      ideal_window(time_value - 100, time_value + 400, "cancelled commit");

      // Cancel inside the lead, the commit still takes effect
      stage(2, fixed_tap(mu_delay($urandom_range(200), 0), 4000, -3000, $urandom));
      time_value = plan(90, $urandom_range(3));
      commit_ok(time_value, 12'h004);
      until_clock(time_value / 4 - 10);
      write(HCE_REG_COMMIT_CTRL, 32'h8000_0000, item);
      scoreboard.check(item.resp == HCE_OKAY, "late cancel gives OKAY");
      difference = time_value - 4 * item.accept_k;
      scoreboard.check(difference < commit_lead, $sformatf("cancel %0d samples ahead", difference));
      if (difference >= commit_lead)
        revert_commit(12'h004);
      until_clock(time_value / 4 + 8);
      expect_status(HCE_ST_COMMIT, 1, "commit inside the lead of a cancel");
      ideal_window(time_value - 100, time_value + 400, "cancel too late");
      clear_status();

      // Cancel exactly at the lead and one sample inside it
      targets = '{commit_lead, commit_lead - 1, commit_lead, commit_lead - 1};
      foreach (targets[index]) begin
        for (int attempt = 0; attempt < 4; attempt++) begin
          stage(3, fixed_tap(mu_delay($urandom_range(200), 0), random_gain(2000, 6000),
                             random_gain(0, 2000), $urandom));
          target_k = now() + 70;
          time_value = 4 * target_k + targets[index];
          commit_ok(time_value, 12'h008);
          control_at(target_k, 32'h8000_0000, item);
          difference = time_value - 4 * item.accept_k;
          $display("cancel of the commit at %0d accepted at clock %0d, %0d samples ahead",
                   time_value, item.accept_k, difference);
          scoreboard.check(item.resp == HCE_OKAY, "cancel gives OKAY");
          if (difference >= commit_lead)
            revert_commit(12'h008);
          until_clock(time_value / 4 + 8);
          expect_status(HCE_ST_COMMIT, difference < commit_lead,
                        $sformatf("cancel %0d samples ahead", difference));
          ideal_window(time_value - 40, time_value + 200,
                       $sformatf("cancel %0d samples ahead", difference));
          clear_status();
          if (difference == targets[index]) begin
            hits[targets[index]] = 1;
            break;
          end
        end
      end
      scoreboard.check(hits.exists(commit_lead), "a cancel placed exactly COMMIT_LEAD ahead");
      scoreboard.check(hits.exists(commit_lead - 1), "a cancel placed COMMIT_LEAD - 1 ahead");
    endtask
  endclass

  // ==========================================================================
  // reset_traffic: asynchronous resets in the middle of traffic
  // ==========================================================================
  class hce_test_reset_traffic extends hce_host_test;
    bit stop;
    bit traffic_done;

    function new(hce_env env);
      super.new("reset_traffic", env);
    endfunction

    task traffic();
      hce_axi_item item;
      bit [31:0]   value;
      int          tap;
      while (!stop) begin
        case ($urandom_range(3))
          0: begin
            tap = $urandom_range(11);
            stage(tap, random_record(3000));
          end
          1: begin
            commit(plan(64 + $urandom_range(200, 30), $urandom_range(3)),
                   12'($urandom_range(12'hFFF, 1)), item);
          end
          2: read_data(15'($urandom_range(HCE_REG_TRIG_HI / 4) * 4), value);
          default: write(HCE_REG_IRQ_EN, $urandom, item);
        endcase
      end
      traffic_done = 1;
    endtask

    task body();
      bit [31:0] value;
      int        nonzero;
      int        words;
      longint    reset_k;
      for (int round = 0; round < 4; round++) begin
        if (!env.adc[0].stimulus.randomize())
          $fatal(1, "stimulus randomize failed");
        if (!env.adc[1].stimulus.randomize())
          $fatal(1, "stimulus randomize failed");
        stop = 0;
        traffic_done = 0;
        fork
          traffic();
        join_none
        clocks($urandom_range(900, 150));
        stop = 1;
        env.reset_dut($urandom_range(6, 1));
        while (!traffic_done)
          @(env.stepped);
        forget();
        reset_k = now();

        // Everything back at reset, no tap survives
        capture(1);
        read_data(HCE_REG_STATUS, value);
        scoreboard.check(value == 0, $sformatf("STATUS 0x%08h after reset", value));
        read_data(HCE_REG_SEQ_STATE, value);
        scoreboard.check(value == 0, $sformatf("SEQ_STATE 0x%08h after reset", value));
        read_data(hce_stage_addr($urandom_range(11), $urandom_range(HCE_W_POFFSET)), value);
        scoreboard.check(value == 0, "staging word cleared by reset");
        clocks(300 + env.latency);
        nonzero = 0;
        words = 0;
        for (int port = 0; port < 2; port++) begin
          for (int index = 0; index < env.dac.captured[port].size(); index++) begin
            words++;
            for (int lane = 0; lane < 4; lane++)
              if (env.dac.captured[port][index].i[lane] != 0
                  || env.dac.captured[port][index].q[lane] != 0)
                nonzero++;
          end
        end
        scoreboard.check(words > 400 && nonzero == 0,
                         $sformatf("round %0d: %0d nonzero output samples after reset", round,
                                   nonzero));
        capture(0);

        // The taps work again after the reset
        stage(5, fixed_tap(mu_delay($urandom_range(40), 0), 4000, 0));
        commit_ok(plan(64, $urandom_range(3)), 12'h020);
      end
      scoreboard.check(env.first_write.size() == 5, "first-clock accesses after every reset");
    endtask
  endclass

  // ==========================================================================
  // registers: reset values, refusals, W1C and interrupt
  // ==========================================================================
  class hce_test_registers extends hce_host_test;
    function new(hce_env env);
      super.new("registers", env);
    endfunction

    task expect_read(bit [14:0] addr, bit [31:0] value, bit [31:0] mask, bit [1:0] resp,
                     string what);
      hce_axi_item item;
      read(addr, item);
      scoreboard.check(item.resp == resp,
                       $sformatf("%s at 0x%04h: RRESP %0d", what, addr, item.resp));
      scoreboard.check(((item.rdata ^ value) & mask) == 0,
                       $sformatf("%s at 0x%04h: 0x%08h, expected 0x%08h under 0x%08h", what,
                                 addr, item.rdata, value, mask));
    endtask

    task expect_write(bit [14:0] addr, bit [31:0] data, bit [3:0] strb, bit [1:0] resp,
                      string what);
      hce_axi_item item;
      write(addr, data, item, strb);
      scoreboard.check(item.resp == resp,
                       $sformatf("%s at 0x%04h strobe %b: BRESP %0d", what, addr, strb, item.resp));
    endtask

    // Playback is not built in this release, so the response is left to the
    // model and only the value is checked.
    task playback_read(bit [14:0] addr, string what);
      hce_axi_item item;
      read(addr, item);
      scoreboard.check(item.rdata == 0, $sformatf("%s at 0x%04h reads 0x%08h", what, addr,
                                                  item.rdata));
    endtask

    // Value after reset, or after the first-clock write where it hit
    function bit [31:0] after_reset(bit [14:0] addr, bit [31:0] value, bit [31:0] mask);
      hce_axi_item item;
      item = env.first_write[$];
      if (item.resp == HCE_OKAY && item.addr == addr)
        return item.data & mask;
      return value;
    endfunction

    task reset_values();
      hce_axi_item item;
      bit [14:0]   base;
      read(HCE_REG_COUNT_LO, item);
      scoreboard.check(item.rdata == 32'(4 * item.accept_k),
                       $sformatf("COUNT_LO 0x%08h at clock %0d", item.rdata, item.accept_k));
      expect_read(HCE_REG_COUNT_HI, 0, '1, HCE_OKAY, "COUNT_HI");
      expect_read(HCE_REG_ID, HCE_ID_VALUE, '1, HCE_OKAY, "ID");
      expect_read(HCE_REG_CONFIG, 32'h0000_0C00 | 32'(env.build), 32'h0000_FF0F, HCE_OKAY,
                  "CONFIG");
      expect_read(HCE_REG_LATENCY, 34, '1, HCE_OKAY, "LATENCY");
      expect_read(HCE_REG_COMMIT_LEAD, 64, '1, HCE_OKAY, "COMMIT_LEAD");
      expect_read(HCE_REG_S_MIN, 128, '1, HCE_OKAY, "S_MIN");
      expect_read(HCE_REG_STATUS, 0, '1, HCE_OKAY, "STATUS");
      expect_read(HCE_REG_IRQ_EN, after_reset(HCE_REG_IRQ_EN, 0, 32'h7FF), '1, HCE_OKAY, "IRQ_EN");
      expect_read(HCE_REG_CLAMP, 0, '1, HCE_OKAY, "CLAMP");
      expect_read(HCE_REG_TRIG_LO, 0, '1, HCE_OKAY, "TRIG_LO");
      expect_read(HCE_REG_TRIG_HI, 0, '1, HCE_OKAY, "TRIG_HI");
      for (int port = 0; port < 2; port++) begin
        base = hce_out_addr(port, 0);
        expect_read(base + HCE_OUT_CTRL, 0, '1, HCE_OKAY, "OUT_CTRL");
        expect_read(base + HCE_OUT_ATTEN, 32'h8000, '1, HCE_OKAY, "ATTEN");
        expect_read(base + HCE_OUT_NOISE_LEVEL, 0, '1, HCE_OKAY, "NOISE_LEVEL");
        expect_read(base + HCE_OUT_NOISE_CTRL, 0, '1, HCE_OKAY, "NOISE_CTRL");
        expect_read(base + HCE_OUT_SEED0, 0, 0, HCE_OKAY, "SEED0");
        expect_read(base + HCE_OUT_SEED3, 0, 0, HCE_OKAY, "SEED3");
        expect_read(base + HCE_OUT_SAT_I, 0, '1, HCE_OKAY, "SAT_I");
        expect_read(base + HCE_OUT_SAT_Q, 0, '1, HCE_OKAY, "SAT_Q");
        expect_read(base + HCE_OUT_SAT_CLEAR, 0, '1, HCE_OKAY, "SAT_CLEAR");
      end
      expect_read(HCE_REG_COMMIT_LO, after_reset(HCE_REG_COMMIT_LO, 0, '1), '1, HCE_OKAY, "COMMIT_LO");
      expect_read(HCE_REG_COMMIT_HI, after_reset(HCE_REG_COMMIT_HI, 0, '1), '1, HCE_OKAY, "COMMIT_HI");
      expect_read(HCE_REG_COMMIT_CTRL, 0, '1, HCE_OKAY, "COMMIT_CTRL");
      expect_read(HCE_REG_SEQ_STATE, 0, '1, HCE_OKAY, "SEQ_STATE");
      playback_read(HCE_REG_PLAY_CTRL, "PLAY_CTRL");
      playback_read(HCE_REG_BANK0_ARM, "BANK0_ARM");
      playback_read(HCE_REG_BANK1_ARM, "BANK1_ARM");
      playback_read(HCE_REG_START_LO, "START_LO");
      playback_read(HCE_REG_START_HI, "START_HI");
      for (int tap = 0; tap < 12; tap++)
        for (int word = 0; word < 16; word++)
          expect_read(hce_stage_addr(tap, word), staged[tap][word], '1, HCE_OKAY, "staging word");
    endtask

    task body();
      hce_axi_item  write_item;
      hce_axi_item  read_item;
      hce_axi_item  count_item;
      bit [14:0]    unmapped[$];
      bit [3:0]     strobes[$];
      bit [31:0]    value;
      bit [31:0]    data;
      longint       count;
      longint       time_value;

      read_config();
      reset_values();

      // Read-write registers
      for (int pass = 0; pass < 4; pass++) begin
        data = $urandom;
        write_ok(HCE_REG_IRQ_EN, data);
        expect_read(HCE_REG_IRQ_EN, data & 32'h7FF, '1, HCE_OKAY, "IRQ_EN");
        data = $urandom;
        write_ok(hce_out_addr(pass % 2, HCE_OUT_ATTEN), data);
        expect_read(hce_out_addr(pass % 2, HCE_OUT_ATTEN), data & 32'hFFFF, '1, HCE_OKAY, "ATTEN");
        write_ok(hce_out_addr(pass % 2, HCE_OUT_CTRL), data);
        expect_read(hce_out_addr(pass % 2, HCE_OUT_CTRL), data & 32'h1, '1, HCE_OKAY, "OUT_CTRL");
        data = $urandom;
        write_ok(HCE_REG_COMMIT_LO, data);
        expect_read(HCE_REG_COMMIT_LO, data, '1, HCE_OKAY, "COMMIT_LO");
        write_ok(HCE_REG_COMMIT_HI, ~data);
        expect_read(HCE_REG_COMMIT_HI, ~data, '1, HCE_OKAY, "COMMIT_HI");
        for (int word = 0; word < 16; word++) begin
          if (word == HCE_W_CONTROL || word == HCE_W_DELAY_HI || word == HCE_W_RAMP
              || word == HCE_W_OFFSET0 || word == HCE_W_OFFSET1)
            continue;
          data = $urandom;
          write_ok(hce_stage_addr(pass * 3, word), data);
          expect_read(hce_stage_addr(pass * 3, word), data, '1, HCE_OKAY, "staging word");
        end
        write_ok(hce_stage_addr(pass * 3, HCE_W_DELAY_HI), $urandom);
        expect_read(hce_stage_addr(pass * 3, HCE_W_DELAY_HI), staged[pass * 3][HCE_W_DELAY_HI],
                    32'h001F_FFFF, HCE_OKAY, "DELAY_HI");
      end
      write_ok(hce_out_addr(0, HCE_OUT_ATTEN), 32'h8000);
      write_ok(hce_out_addr(1, HCE_OUT_ATTEN), 32'h8000);
      write_ok(hce_out_addr(0, HCE_OUT_CTRL), 0);
      write_ok(hce_out_addr(1, HCE_OUT_CTRL), 0);

      // Noise level below 3.0 refused, zero and 3.0 accepted
      expect_write(hce_out_addr(0, HCE_OUT_NOISE_LEVEL), 32'h0000_0001, 4'hF, HCE_SLVERR,
                   "noise level 2^-12");
      expect_read(HCE_REG_STATUS, 32'd1 << HCE_ST_PROG_ERR, 32'd1 << HCE_ST_PROG_ERR, HCE_OKAY,
                  "PROG_ERR after a noise level below 3.0");
      expect_read(hce_out_addr(0, HCE_OUT_NOISE_LEVEL), 0, '1, HCE_OKAY, "NOISE_LEVEL kept");
      expect_write(hce_out_addr(1, HCE_OUT_NOISE_LEVEL), 32'h000D_0001, 4'hF, HCE_SLVERR,
                   "noise level 2.0");
      expect_write(hce_out_addr(1, HCE_OUT_NOISE_LEVEL), 32'h0000_2FFF, 4'hF, HCE_SLVERR,
                   "noise level just below 3.0");
      expect_write(hce_out_addr(1, HCE_OUT_NOISE_LEVEL), 32'h000C_0003, 4'hF, HCE_OKAY,
                   "noise level 3.0");
      expect_read(hce_out_addr(1, HCE_OUT_NOISE_LEVEL), 32'h000C_0003, 32'h000F_FFFF, HCE_OKAY,
                  "NOISE_LEVEL");
      expect_write(hce_out_addr(1, HCE_OUT_NOISE_LEVEL), 0, 4'hF, HCE_OKAY, "noise level 0");
      clear_status();

      // Read-only registers refuse writes and keep their value
      expect_write(HCE_REG_ID, $urandom, 4'hF, HCE_SLVERR, "write to ID");
      expect_read(HCE_REG_ID, HCE_ID_VALUE, '1, HCE_OKAY, "ID after a write");
      expect_write(HCE_REG_LATENCY, 0, 4'hF, HCE_SLVERR, "write to LATENCY");
      expect_read(HCE_REG_LATENCY, 34, '1, HCE_OKAY, "LATENCY after a write");
      expect_write(HCE_REG_CONFIG, 0, 4'hF, HCE_SLVERR, "write to CONFIG");
      expect_write(HCE_REG_COUNT_LO, 0, 4'hF, HCE_SLVERR, "write to COUNT_LO");
      expect_write(hce_out_addr(1, HCE_OUT_SAT_I), 5, 4'hF, HCE_SLVERR, "write to SAT_I");
      expect_read(hce_out_addr(1, HCE_OUT_SAT_I), 0, '1, HCE_OKAY, "SAT_I after a write");
      expect_write(HCE_REG_SEQ_STATE, 1, 4'hF, HCE_SLVERR, "write to SEQ_STATE");

      // Unmapped addresses
      unmapped = '{15'h0014, 15'h0018, 15'h001C, 15'h002C, 15'h0040, 15'h00FC, 15'h012C,
                   15'h013C, 15'h016C, 15'h0180, 15'h01FC, 15'h0210, 15'h02FC, 15'h030C,
                   15'h0318, 15'h0400, 15'h0FFC, 15'h1300, 15'h2000, 15'h3FFC};
      foreach (unmapped[index]) begin
        expect_read(unmapped[index], 0, '1, HCE_SLVERR, "unmapped read");
        expect_write(unmapped[index], $urandom, 4'hF, HCE_SLVERR, "unmapped write");
      end
      expect_read(15'h0014, 0, '1, HCE_SLVERR, "unmapped read after a write");

      // Partial strobes refused, nothing changes
      strobes = '{4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1110, 4'b1000, 4'b0110};
      write_ok(HCE_REG_IRQ_EN, 32'h0000_0155);
      foreach (strobes[index]) begin
        expect_write(HCE_REG_IRQ_EN, 32'h0000_02AA, strobes[index], HCE_SLVERR, "partial strobe");
        expect_read(HCE_REG_IRQ_EN, 32'h0000_0155, '1, HCE_OKAY, "IRQ_EN after a partial strobe");
        expect_write(hce_stage_addr(7, HCE_W_RATE), $urandom, strobes[index], HCE_SLVERR,
                     "partial strobe");
        expect_read(hce_stage_addr(7, HCE_W_RATE), staged[7][HCE_W_RATE], '1, HCE_OKAY,
                    "staging word after a partial strobe");
      end
      write_ok(HCE_REG_IRQ_EN, 0);

      // Address bits [1:0] ignored
      expect_read(15'h0001, HCE_ID_VALUE, '1, HCE_OKAY, "ID at byte 1");
      expect_read(15'h0003, HCE_ID_VALUE, '1, HCE_OKAY, "ID at byte 3");
      write_ok(HCE_REG_IRQ_EN + 2, 32'h0000_0021);
      expect_read(HCE_REG_IRQ_EN, 32'h21, '1, HCE_OKAY, "IRQ_EN written at byte 2");
      write_ok(HCE_REG_IRQ_EN, 0);

      // COUNT_LO then COUNT_HI is one value
      read(HCE_REG_COUNT_LO, count_item);
      read_data(HCE_REG_COUNT_HI, value);
      count = {value, count_item.rdata};
      scoreboard.check(count == 4 * count_item.accept_k,
                       $sformatf("count %0d read at clock %0d", count, count_item.accept_k));

      // A read and a write in the same clock, the write goes first
      data = $urandom & 32'h7FF;
      write_item = env.axi.push_write(HCE_REG_IRQ_EN, data, 4'hF, 1);
      read_item = env.axi.push_read(HCE_REG_IRQ_EN, 1);
      wait_item(write_item);
      wait_item(read_item);
      if (write_item.accept_k == read_item.accept_k)
        scoreboard.check(read_item.rdata == data, "read in the clock of a write sees the write");
      $display("same-clock write at %0d, read at %0d", write_item.accept_k, read_item.accept_k);
      write_ok(HCE_REG_IRQ_EN, 0);

      // W1C with LATE, BUSY, PROG_ERR, TRIG and COMMIT raised
      stage(0, fixed_tap(mu_delay(3, 0, 0), 2000, 0));
      time_value = plan(150, 1);
      commit_ok(time_value, 12'h001);
      commit(time_value + 4, 12'h001, write_item);
      scoreboard.check(write_item.resp == HCE_SLVERR, "commit while pending refused");
      until_clock(time_value / 4 + 8);
      commit(0, 12'h001, write_item);
      scoreboard.check(write_item.resp == HCE_SLVERR, "late commit refused");
      expect_write(hce_out_addr(1, HCE_OUT_NOISE_LEVEL), 32'h0000_1000, 4'hF, HCE_SLVERR,
                   "noise level 1.0");
      env.trigger.pulse(2, 3);
      clocks(8);
      data = (32'd1 << HCE_ST_LATE) | (32'd1 << HCE_ST_BUSY) | (32'd1 << HCE_ST_PROG_ERR)
           | (32'd1 << HCE_ST_TRIG) | (32'd1 << HCE_ST_COMMIT);
      expect_read(HCE_REG_STATUS, data, data, HCE_OKAY, "flags raised");
      write_ok(HCE_REG_STATUS, 32'd1 << HCE_ST_LATE);
      expect_read(HCE_REG_STATUS, data & ~(32'd1 << HCE_ST_LATE), data, HCE_OKAY, "LATE cleared");
      write_ok(HCE_REG_STATUS, 0);
      expect_read(HCE_REG_STATUS, data & ~(32'd1 << HCE_ST_LATE), data, HCE_OKAY, "zero written");
      write_ok(HCE_REG_STATUS, (32'd1 << HCE_ST_BUSY) | (32'd1 << HCE_ST_TRIG));
      expect_read(HCE_REG_STATUS, (32'd1 << HCE_ST_PROG_ERR) | (32'd1 << HCE_ST_COMMIT), data,
                  HCE_OKAY, "BUSY and TRIG cleared");

      // Interrupt follows STATUS and IRQ_EN
      write_ok(HCE_REG_IRQ_EN, 32'd1 << HCE_ST_TRIG);
      clocks(4);
      scoreboard.check(env.vif.irq === 1'b0, "irq low with TRIG clear");
      write_ok(HCE_REG_IRQ_EN, 32'd1 << HCE_ST_COMMIT);
      clocks(4);
      scoreboard.check(env.vif.irq === 1'b1, "irq high with COMMIT set and enabled");
      write_ok(HCE_REG_STATUS, 32'hFFFF_FFFF);
      clocks(4);
      scoreboard.check(env.vif.irq === 1'b0, "irq low after the W1C clear");
      write_ok(HCE_REG_IRQ_EN, 0);

      // Second reset, values back
      reset($urandom_range(5, 1));
      reset_values();
    endtask
  endclass

  // ==========================================================================
  // trigger: timestamps of rising edges
  // ==========================================================================
  class hce_test_trigger extends hce_host_test;
    function new(hce_env env);
      super.new("trigger", env);
    endfunction

    task body();
      hce_axi_item item;
      bit [31:0]   low;
      bit [31:0]   high;
      longint      stamp;
      int          pulses;

      read_config();
      write_ok(HCE_REG_IRQ_EN, 32'd1 << HCE_ST_TRIG);
      clocks($urandom_range(200, 20));
      for (int index = 0; index < 10; index++) begin
        env.trigger.pulse($urandom_range(6, 1), $urandom_range(12, 2));
        pulses++;
        if (index % 3 == 2) begin
          env.trigger.pulse($urandom_range(3, 1), $urandom_range(3, 1));
          pulses++;
        end
        clocks(6);
        scoreboard.check(env.trigger.seen.size() == pulses,
                         $sformatf("%0d rising edges seen for %0d pulses", env.trigger.seen.size(),
                                   pulses));
        read_data(HCE_REG_TRIG_LO, low);
        read_data(HCE_REG_TRIG_HI, high);
        stamp = {high, low};
        scoreboard.check(stamp == 4 * env.trigger.seen[$],
                         $sformatf("trigger time %0d, first flop saw the edge at clock %0d", stamp,
                                   env.trigger.seen[$]));
        expect_status(HCE_ST_TRIG, 1, "trigger");
        scoreboard.check(env.vif.irq === 1'b1, "irq high on TRIG");
        write_ok(HCE_REG_STATUS, 32'd1 << HCE_ST_TRIG);
        clocks(4);
        scoreboard.check(env.vif.irq === 1'b0, "irq low after clearing TRIG");
        clocks($urandom_range(300, 1));
      end
      write_ok(HCE_REG_IRQ_EN, 0);
    endtask
  endclass

  // ==========================================================================
  // random: random commits and register traffic
  // ==========================================================================
  typedef enum int {
    HCE_ACT_COMMIT,
    HCE_ACT_LATE,
    HCE_ACT_BUSY,
    HCE_ACT_CANCEL,
    HCE_ACT_REGISTER,
    HCE_ACT_SETTING,
    HCE_ACT_STIMULUS,
    HCE_ACT_TRIGGER,
    HCE_ACT_WAIT
  } hce_action_e;

  class hce_random_action;
    rand hce_action_e kind;
    rand bit [11:0]   mask;
    rand int unsigned ahead;
    rand int unsigned lane;
    rand int unsigned wait_clocks;
    rand int unsigned registers;

    constraint c_kind {
      kind dist {HCE_ACT_COMMIT :/ 30, HCE_ACT_LATE :/ 5, HCE_ACT_BUSY :/ 5, HCE_ACT_CANCEL :/ 5,
                 HCE_ACT_REGISTER :/ 25, HCE_ACT_SETTING :/ 8, HCE_ACT_STIMULUS :/ 6,
                 HCE_ACT_TRIGGER :/ 6, HCE_ACT_WAIT :/ 10};
    }
    constraint c_values {
      mask != 0;
      ahead inside {[0:300]};
      lane < 4;
      wait_clocks inside {[1:400]};
      registers inside {[1:12]};
    }
  endclass

  class hce_test_random extends hce_host_test;
    function new(hce_env env);
      super.new("random", env);
    endfunction

    virtual function longint clock_limit();
      return 120000;
    endfunction

    function bit [14:0] random_address();
      case ($urandom_range(9))
        0: return 15'($urandom_range(15) * 4);
        1: return hce_out_addr($urandom_range(1), 6'($urandom_range(10) * 4));
        2: return 15'($urandom_range(HCE_REG_START_HI / 4, HCE_REG_COMMIT_LO / 4) * 4);
        3, 4: return hce_stage_addr($urandom_range(11), $urandom_range(15));
        5: return 15'(HCE_REG_SCEN_BASE + 4 * $urandom_range(4095));
        6: return 15'($urandom);
        default: return 15'($urandom_range(HCE_REG_TRIG_HI / 4) * 4);
      endcase
    endfunction

    // Writes that leave the commit and path settings of the test alone
    task register_traffic(int count);
      hce_axi_item item;
      bit [14:0]   addr;
      bit [31:0]   data;
      bit [3:0]    strb;
      for (int index = 0; index < count; index++) begin
        addr = random_address();
        if ($urandom_range(2) == 0) begin
          read(addr, item);
          continue;
        end
        strb = ($urandom_range(5) == 0) ? 4'($urandom) : 4'hF;
        data = $urandom;
        if (addr[14:2] == HCE_REG_COMMIT_CTRL[14:2] || addr[14:2] == HCE_REG_COMMIT_LO[14:2]
            || addr[14:2] == HCE_REG_COMMIT_HI[14:2])
          continue;
        if (addr[14:2] == hce_out_addr(0, HCE_OUT_ATTEN) >> 2
            || addr[14:2] == hce_out_addr(1, HCE_OUT_ATTEN) >> 2)
          data[15:12] = 4'h4 + data[13:12];
        write(addr, data, item, strb);
        if (item.resp == HCE_OKAY && addr >= HCE_REG_STAGE_BASE && addr <= HCE_REG_STAGE_END)
          staged_record[(addr - HCE_REG_STAGE_BASE) / 'h40] = null;
      end
    endtask

    task random_commit(hce_random_action action);
      hce_tap_record record;
      hce_axi_item   item;
      longint        time_value;
      bit            pending;

      // Stay clear of the clocks where a pending commit takes effect, where
      // BUSY is not decided
      if (pending_time >= 0 && 4 * now() > pending_time - 4 * 80
          && 4 * now() < pending_time + 4 * 12)
        wait_applied();
      time_value = plan(64 + 40 + action.ahead, action.lane);
      for (int tap = 0; tap < 12; tap++) begin
        if (!action.mask[tap])
          continue;
        record = random_record(2000);
        if (record.load_gain) begin
          record.step_i = track[tap].ramp_step(time_value, 0, record.gain_i, record.ramp);
          record.step_q = track[tap].ramp_step(time_value, 1, record.gain_q, record.ramp);
        end
        stage(tap, record);
      end
      time_value = ensure_lead(time_value);
      commit(time_value, action.mask, item);
      if (item.abandoned)
        return;
      pending = pending_time >= 0 && 4 * item.accept_k < pending_time - 64;
      if (pending) begin
        scoreboard.check(item.resp == HCE_SLVERR,
                         $sformatf("commit at %0d while %0d is pending refused", time_value,
                                   pending_time));
      end else if (pending_time < 0 || 4 * item.accept_k > pending_time + 48) begin
        scoreboard.check(item.resp == HCE_OKAY,
                         $sformatf("commit at %0d accepted at clock %0d, last at %0d, accepted",
                                   time_value, item.accept_k, pending_time));
      end
      if (item.resp == HCE_OKAY) begin
        pending_time = time_value;
        apply_commit(time_value, action.mask);
      end
    endtask

    task body();
      hce_random_action action;
      hce_axi_item      item;
      longint           time_value;

      read_config();
      random_tones(0);
      random_tones(1);
      action = new();
      for (int step = 0; step < 70; step++) begin
        if (!action.randomize())
          $fatal(1, "action randomize failed");
        case (action.kind)
          HCE_ACT_COMMIT: random_commit(action);
          HCE_ACT_BUSY: begin
            action.ahead = $urandom_range(300, 160);
            random_commit(action);
            random_commit(action);
          end
          HCE_ACT_LATE: begin
            time_value = 4 * now() + $urandom_range(60) - 200;
            commit((time_value < 0) ? 0 : time_value, action.mask, item);
            scoreboard.check(item.resp == HCE_SLVERR, "commit behind the lead refused");
          end
          HCE_ACT_CANCEL: begin
            write(HCE_REG_COMMIT_CTRL, 32'h8000_0000 | action.mask, item);
            scoreboard.check(item.resp == HCE_OKAY, "cancel gives OKAY");
            if (pending_time >= 4 * item.accept_k + commit_lead)
              pending_time = -1;
          end
          HCE_ACT_REGISTER: register_traffic(action.registers);
          HCE_ACT_SETTING: begin
            write_ok(hce_out_addr(action.lane % 2, HCE_OUT_CTRL), $urandom_range(1));
            write_ok(hce_out_addr(action.lane / 2, HCE_OUT_ATTEN), $urandom_range(16'hC000, 16'h2000));
            write_ok(hce_out_addr(action.lane % 2, HCE_OUT_SAT_CLEAR), 1);
          end
          HCE_ACT_STIMULUS: begin
            if (!env.adc[action.lane % 2].stimulus.randomize())
              $fatal(1, "stimulus randomize failed");
          end
          HCE_ACT_TRIGGER: env.trigger.pulse($urandom_range(4, 1), $urandom_range(6, 1));
          default: clocks(action.wait_clocks);
        endcase
      end
    endtask
  endclass

  // ==========================================================================
  // irq_clear: events cleared in the clock of their first read
  // ==========================================================================
  // STATUS is read in every clock around an event, with both ready lines
  // high, and irq in clock c must show IRQ_EN of the flags read at c - 5 and
  // c - 4. A STATUS write accepted in the clock of the first read that sees
  // the event clears it, so that no read sees the flag and irq stays low.
  localparam int     IRQ_READS_BEFORE = 8;
  localparam int     IRQ_READS_AFTER  = 8;
  localparam longint IRQ_COMMIT_CLOCK = 27;
  localparam longint IRQ_COMMIT_TIME  = 230;
  localparam int     IRQ_SAT_DELAY    = 16;
  localparam int     IRQ_SAT_GAIN     = 32767;
  localparam int     IRQ_SAT_SPAN     = 10;

  class hce_test_irq_clear extends hce_play_test;
    function new(hce_env env);
      super.new("irq_clear", env);
    endfunction

    virtual function longint clock_limit();
      return 30000;
    endfunction

    // Reads of STATUS from clock first to last, and with clear_k >= 0 a W1C
    // write of the flag accepted at clear_k, after which the flag is never
    // read and irq stays low. The model spreads a window event (SAT) over
    // its whole window, so a clear inside it leaves reads and irq undecided.
    // Such an event is judged on the reads and the level, and the model
    // must decide every clock only when exact is set.
    task status_window(string what, int flag, longint first, longint last, longint clear_k,
                       bit exact, output bit [31:0] seen[$]);
      hce_axi_item reads[$];
      hce_axi_item clear;
      bit [31:0]   enable;
      bit          hidden;
      bit          expected;
      logic        level;
      int          answer;
      int          compared;
      int          undecided;
      string       misplaced;
      string       bad_reads;
      string       bad_levels;
      string       bad_answers;
      string       high;

      enable = 32'd1 << flag;
      hidden = clear_k >= 0;
      seen.delete();
      scoreboard.check(now() <= first - 3,
                       $sformatf("%s: clock %0d leaves room for the first read at %0d", what,
                                 now(), first));

      // Requests at their clocks
      env.irq.watch(first + 5, last + 4);
      fast.burst_wanted = 1;
      until_clock(first - 2);
      for (longint clock = first; clock <= last; clock++)
        reads.push_back(env.axi.push_read(HCE_REG_STATUS));
      if (hidden)
        write_at(clear_k, HCE_REG_STATUS, enable, clear);
      foreach (reads[index])
        wait_item(reads[index]);
      until_clock(last + 6);

      // Acceptance clocks
      foreach (reads[index])
        if (!reads[index].accepted || reads[index].accept_k != first + index)
          misplaced = {misplaced, $sformatf(" read for %0d at %0d", first + index,
                                            reads[index].accept_k)};
      if (hidden && (!clear.accepted || clear.accept_k != clear_k || clear.resp != PLAY_OKAY))
        misplaced = {misplaced, $sformatf(" clear for %0d at %0d response %0d", clear_k,
                                          clear.accept_k, clear.resp)};
      scoreboard.check(misplaced == "", {what, ": requests accepted as planned,", misplaced});

      // Reads against the model, and a hidden flag clear
      foreach (reads[index]) begin
        seen.push_back(reads[index].rdata);
        if (!reads[index].expected_mask[flag])
          undecided++;
        if (!reads[index].match || reads[index].resp != PLAY_OKAY
            || (hidden && (reads[index].rdata[flag] || (exact && !reads[index].expected_mask[flag]))))
          bad_reads = {bad_reads, $sformatf(" clock %0d 0x%03h (model 0x%03h under 0x%03h)",
                                            reads[index].accept_k, reads[index].rdata,
                                            reads[index].expected_data,
                                            reads[index].expected_mask & 32'h7FF)};
      end
      scoreboard.check(bad_reads == "", {what, ": STATUS reads,", bad_reads});

      // irq of every clock from both reads before it
      for (longint clock = first + 5; clock <= last + 4; clock++) begin
        expected = ((seen[clock - 5 - first] | seen[clock - 4 - first]) & enable) != 0;
        if (!env.irq.watch_level.exists(clock)) begin
          bad_levels = {bad_levels, $sformatf(" %0d not sampled", clock)};
          continue;
        end
        level = env.irq.watch_level[clock];
        answer = env.irq.watch_answer[clock];
        if (level === 1'b1)
          high = {high, $sformatf(" %0d", clock)};
        if (level !== expected)
          bad_levels = {bad_levels, $sformatf(" %0d:%b", clock, level)};
        if (answer >= 0)
          compared++;
        else
          undecided++;
        if (answer >= 0 ? answer != int'(expected) : hidden && exact)
          bad_answers = {bad_answers, $sformatf(" %0d:%0d", clock, answer)};
      end
      $display("%s: reads %0d-%0d, clear at %0d, irq high at clocks%s, %0d of %0d clocks compared with the model, %0d reads and irq clocks undecided by it",
               what, first, last, clear_k, (high == "") ? " none" : high, compared,
               last - first, undecided);
      scoreboard.check(bad_levels == "",
                       {what, ": irq follows STATUS & IRQ_EN of the reads, differs at", bad_levels});
      scoreboard.check(bad_answers == "", {what, ": model irq answers", bad_answers});
      if (hidden && exact)
        scoreboard.check(compared == last - first,
                         $sformatf("%s: irq compared with the model on %0d of %0d clocks", what,
                                   compared, last - first));
      env.irq.watch(1, 0);
    endtask

    function longint first_seen(bit [31:0] seen[$], int flag, longint first);
      foreach (seen[index])
        if (seen[index][flag])
          return first + index;
      return -1;
    endfunction

    // Launch clock of the one captured DAC word with a saturated sample
    function longint saturated_launch();
      int     words[longint];
      longint found;
      for (int port = 0; port < 2; port++)
        for (int index = 0; index < env.dac.captured[port].size(); index++)
          for (int lane = 0; lane < 4; lane++)
            if (env.dac.captured[port][index].i[lane] inside {32767, -32768}
                || env.dac.captured[port][index].q[lane] inside {32767, -32768})
              words[env.dac.captured[port][index].m] = 1;
      if (words.size() != 1)
        return -1;
      void'(words.first(found));
      return found + env.latency;
    endfunction

    // Commit taking effect at sample 230 in output clock 57, lane 2
    task commit_case();
      hce_axi_item items[$];
      hce_axi_item item;
      bit [31:0]   seen[$];

      fast.burst_wanted = 1;
      items.push_back(env.axi.push_write(HCE_REG_IRQ_EN, 32'd1 << HCE_ST_COMMIT));
      items.push_back(env.axi.push_write(HCE_REG_COMMIT_LO, IRQ_COMMIT_TIME[31:0]));
      items.push_back(env.axi.push_write(HCE_REG_COMMIT_HI, IRQ_COMMIT_TIME[63:32]));
      stage(0, fixed_tap(0, 16'h1000, 0));
      foreach (items[index]) begin
        wait_item(items[index]);
        scoreboard.check(items[index].resp == PLAY_OKAY,
                         $sformatf("write to 0x%04h gives OKAY", items[index].addr));
      end

      write_at(IRQ_COMMIT_CLOCK, HCE_REG_COMMIT_CTRL, 32'h0000_0001, item);
      scoreboard.check(item.accept_k == IRQ_COMMIT_CLOCK && item.resp == PLAY_OKAY,
                       $sformatf("commit at %0d accepted at clock %0d, response %0d",
                                 IRQ_COMMIT_TIME, item.accept_k, item.resp));
      if (item.resp == PLAY_OKAY) begin
        apply_commit(IRQ_COMMIT_TIME, 12'h001);
        pending_time = IRQ_COMMIT_TIME;
      end

      status_window("COMMIT", HCE_ST_COMMIT, IRQ_COMMIT_TIME / 4 - IRQ_READS_BEFORE,
                    IRQ_COMMIT_TIME / 4 + IRQ_READS_AFTER, IRQ_COMMIT_TIME / 4, 1, seen);
    endtask

    // Impulse through tap 0 at full gain saturates one DAC word. Two runs
    // without a clear give the clock of the first read that sees SAT, and
    // the third clears it in that clock.
    task sat_case();
      bit [31:0] seen[$];
      longint    sample[3];
      longint    launch[3];
      longint    seen_k[2];
      longint    estimate;
      longint    event_k;
      longint    shift;
      int        lane;

      write_ok(HCE_REG_IRQ_EN, 32'd1 << HCE_ST_SAT);
      stage(0, fixed_tap(mu_delay(IRQ_SAT_DELAY, 0, 0), IRQ_SAT_GAIN, 0));
      commit_ok(plan(80, 0), 12'h001);
      wait_applied();
      lane = $urandom_range(2, 1);

      for (int run = 0; run < 3; run++) begin
        clear_flags(32'd1 << HCE_ST_SAT);
        capture(1);
        sample[run] = plan(40 + $urandom_range(20), lane);
        env.adc[0].stimulus.set_impulse(sample[run], 2047, 2047);
        estimate = (sample[run] + IRQ_SAT_DELAY) / 4 + env.latency;
        if (run < 2) begin
          status_window($sformatf("SAT run %0d", run), HCE_ST_SAT, estimate - IRQ_SAT_SPAN,
                        estimate + IRQ_SAT_SPAN, -1, 0, seen);
          seen_k[run] = first_seen(seen, HCE_ST_SAT, estimate - IRQ_SAT_SPAN);
        end else begin
          event_k = seen_k[0] + (sample[2] - sample[0]) / 4;
          status_window("SAT", HCE_ST_SAT, event_k - IRQ_READS_BEFORE,
                        event_k + IRQ_READS_AFTER, event_k, 0, seen);
        end
        launch[run] = saturated_launch();
        capture(0);
        $display("SAT run %0d: impulse at sample %0d, saturated word launched at clock %0d%s",
                 run, sample[run], launch[run],
                 (run < 2) ? $sformatf(", first read at clock %0d", seen_k[run]) : "");
        scoreboard.check(launch[run] >= 0,
                         $sformatf("SAT run %0d: one saturated DAC word", run));
      end

      // Same offsets in every run
      for (int run = 0; run < 2; run++)
        scoreboard.check(seen_k[run] >= launch[run] - 4 && seen_k[run] <= launch[run] + 4,
                         $sformatf("SAT run %0d: first read at %0d, word launched at %0d", run,
                                   seen_k[run], launch[run]));
      shift = (sample[1] - sample[0]) / 4;
      scoreboard.check(seen_k[1] - seen_k[0] == shift && launch[1] - launch[0] == shift,
                       "SAT runs 0 and 1 seen at the same offset");
      shift = (sample[2] - sample[0]) / 4;
      scoreboard.check(launch[2] - launch[0] == shift,
                       $sformatf("SAT: cleared word launched at %0d, clock %0d planned",
                                 launch[2], launch[0] + shift));
    endtask

    // In-time group, then a late last group completing at the limit with
    // PLAY_END and BANK0_FREE
    task late_case();
      hce_scenario scenario;
      bit [31:0]   seen[$];
      longint      start_sample;
      longint      event_k;
      int          lane;

      lane = $urandom_range(3);
      scenario = new();
      scenario.groups.push_back(make_group(1, s_min + lane, 1));
      scenario.groups.push_back(make_group(1, s_min + lane + 60, 1));
      scenario.groups[$].last_scenario = 1;
      scenario.chunk_groups.push_back(2);
      load_chunk(scenario, 0, 0);
      fast.burst_wanted = 1;
      arm_ok(0, scenario.records(0));
      write_ok(HCE_REG_IRQ_EN, 32'd1 << HCE_ST_LATE);
      clear_flags('1);
      start(start_sample);
      scenario.predict(start_sample, s_min);
      scoreboard.check(!scenario.groups[0].late && scenario.groups[1].late,
                       "LATE: second group planned late");
      apply_group(scenario.groups[0]);

      event_k = scenario.groups[1].complete / 4;
      status_window("LATE", HCE_ST_LATE, event_k - IRQ_READS_BEFORE, event_k + IRQ_READS_AFTER,
                    event_k, 1, seen);
      scoreboard.check(first_seen(seen, HCE_ST_PLAY_END, event_k - IRQ_READS_BEFORE) == event_k,
                       $sformatf("LATE: group completes at clock %0d", event_k));
    endtask

    task body();
      commit_case();
      read_play_config();
      sat_case();
      late_case();
      clocks(100);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================
  function automatic hce_test_base hce_make_host_test(string name, hce_env env);
    hce_test_commit_late      commit_late;
    hce_test_busy_cancel      busy_cancel;
    hce_test_reset_traffic    reset_traffic;
    hce_test_registers        registers;
    hce_test_trigger          trigger;
    hce_test_random           random;
    hce_test_irq_clear        irq_clear;
    case (name)
      "commit_late": begin
        commit_late = new(env);
        return commit_late;
      end
      "busy_cancel": begin
        busy_cancel = new(env);
        return busy_cancel;
      end
      "reset_traffic": begin
        reset_traffic = new(env);
        return reset_traffic;
      end
      "registers": begin
        registers = new(env);
        return registers;
      end
      "trigger": begin
        trigger = new(env);
        return trigger;
      end
      "random": begin
        random = new(env);
        return random;
      end
      "irq_clear": begin
        irq_clear = new(env);
        return irq_clear;
      end
      default: return null;
    endcase
  endfunction

endpackage
