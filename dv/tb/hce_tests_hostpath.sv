// ============================================================================
// hce_tests_hostpath.sv  Pipelined host path tests of both tops
// ============================================================================

`timescale 1ps/1ps

package hce_tests_hostpath_pkg;

  import hce_tb_pkg::*;
  import hce_tests_play_pkg::*;

  `include "hce_params.vh"
  `include "hce_record.vh"
  `include "hce_regmap.vh"

  localparam bit [1:0] PATH_OKAY   = 2'b00;
  localparam bit [1:0] PATH_SLVERR = 2'b10;

  // Host path figures of the specification
  localparam int PATH_WRITES_OUTSTANDING = 8;
  localparam int PATH_READS_OUTSTANDING  = 8;
  localparam int PATH_STOP_BUSY          = 15;
  localparam int PATH_REGISTER_READ      = 5;

  // ==========================================================================
  // Shared steps
  // ==========================================================================
  virtual class hce_hostpath_test extends hce_play_test;
    function new(string name, hce_env env);
      super.new(name, env);
    endfunction

    // Every write outcome is decided by the model at its acceptance clock
    task finish_path_checks();
      scoreboard.check(scoreboard.undecided == 0,
                       $sformatf("%0d write responses left undecided by the model",
                                 scoreboard.undecided));
      finish_checks();
    endtask

    function bit [31:0] control_word(bit last_group, bit last_scenario, int tap);
      bit [31:0] value;
      value = 32'h0000_003F;
      value[HCE_C_ENABLE] = 1'b1;
      value[HCE_C_TAP_MSB:HCE_C_TAP_LSB] = 4'(tap);
      value[HCE_C_LAST_GROUP] = last_group;
      value[HCE_C_LAST_SCENARIO] = last_scenario;
      return value;
    endfunction

    // Words 1 to 15 of a record, then its CONTROL word, without waiting
    function void put_record_control_last(int bank, int index, hce_tap_record record,
                                          ref hce_axi_item items[$]);
      for (int word = 1; word < 16; word++)
        items.push_back(env.axi.push_write(play_ram_addr(bank, index, word), record.word(word)));
      items.push_back(env.axi.push_write(play_ram_addr(bank, index, 0), record.word(0)));
    endfunction

    // A commit of one tap at time_value, written in order and waited for
    task host_commit(int tap, longint time_value, output hce_axi_item item);
      stage(tap, fixed_tap(mu_delay($urandom_range(300), $urandom_range(16'hFFFF)),
                           random_gain(2000, 6000), random_gain(0, 2000), $urandom));
      commit(time_value, 12'(1 << tap), item);
    endtask
  endclass

  // ==========================================================================
  // arm_last_group: arming decided by a CONTROL word written one clock before
  // ==========================================================================
  class hce_test_arm_last_group extends hce_hostpath_test;
    int hits[string];

    function new(hce_env env);
      super.new("arm_last_group", env);
    endfunction

    // Record count - 1 holds the opposite flag; its CONTROL word is written
    // again and the arm follows in the next clock
    task rewrite_and_arm(int bank, int count, bit last_group);
      hce_axi_item items[$];
      hce_axi_item control;
      hce_axi_item arm_item;
      hce_tap_record record;
      for (int index = 0; index < count; index++) begin
        record = play_fixed($urandom_range(11));
        record.control_flags = {1'b0, (index == count - 1) ? !last_group : 1'b0};
        put_record(bank, index, record, items);
      end
      fast.burst_wanted = 1;
      settle_writes(items, $sformatf("bank %0d, %0d records", bank, count));
      control = env.axi.push_write(play_ram_addr(bank, count - 1, 0),
                                   control_word(last_group, 0, $urandom_range(11)));
      arm_item = env.axi.push_write(play_arm_addr(bank), count);
      wait_item(control);
      wait_item(arm_item);
      fast.burst_wanted = 0;
      scoreboard.check(arm_item.accept_k == control.accept_k + 1,
                       $sformatf("arm accepted at clock %0d, CONTROL at %0d", arm_item.accept_k,
                                 control.accept_k));
      scoreboard.check(arm_item.resp == (last_group ? PATH_OKAY : PATH_SLVERR),
                       $sformatf("bank %0d armed with %0d records right after LAST_GROUP %0d",
                                 bank, count, last_group));
      if (arm_item.accept_k == control.accept_k + 1)
        hits[$sformatf("%0d", last_group)] = 1;
      if (arm_item.resp == PATH_OKAY)
        write_ok(HCE_REG_PLAY_CTRL, 1 << HCE_PLAY_STOP);
      clear_flags('1);
    endtask

    // Bank 1 refilled at one write a clock while bank 0 plays, the CONTROL
    // word of each record last and the arm in the clock after the last one
    task refill_and_arm(int records_per_bank);
      hce_scenario   scenario;
      hce_play_group group;
      hce_axi_item   items[$];
      hce_axi_item   arm_item;
      longint        start_sample;
      longint        offset;
      int            index;
      scenario = new();
      offset = 0;
      for (int chunk = 0; chunk < 2; chunk++) begin
        scenario.chunk_groups.push_back(0);
        for (int left = records_per_bank; left > 0; left -= group.size()) begin
          offset += s_min + 100 + $urandom_range(40);
          if (chunk == 0)
            offset += 16 * 4 * 6;
          group = make_group((left < 3) ? left : $urandom_range(3, 1), offset);
          scenario.groups.push_back(group);
          scenario.chunk_groups[chunk]++;
        end
      end
      scenario.groups[$].last_scenario = 1;
      load_chunk(scenario, 0, 0);
      arm_ok(0, scenario.records(0));
      clear_flags('1);
      start(start_sample);
      scenario.predict(start_sample, s_min);

      fast.burst_wanted = 1;
      for (int group_index = scenario.first_group(1); group_index <= scenario.last_group(1);
           group_index++) begin
        seal(scenario.groups[group_index]);
        foreach (scenario.groups[group_index].records[record])
          put_record_control_last(1, index++, scenario.groups[group_index].records[record], items);
      end
      arm_item = env.axi.push_write(HCE_REG_BANK1_ARM, scenario.records(1));
      items.push_back(arm_item);
      settle_writes(items, "refill of bank 1 during playback");
      fast.burst_wanted = 0;
      scoreboard.check(arm_item.accept_k == items[items.size() - 2].accept_k + 1,
                       "arm in the clock after the last CONTROL word");
      scoreboard.check(arm_item.resp == PATH_OKAY, "bank 1 armed during playback");
      scoreboard.check(4 * arm_item.accept_k + commit_lead <= scenario.chunk_end(0),
                       "bank 1 armed before bank 0 ends");
      if (arm_item.accept_k == items[items.size() - 2].accept_k + 1)
        hits["refill"] = 1;
      after_sample(scenario.groups[$].complete);
      expect_flags((32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_UNDERRUN)
                   | (32'd1 << HCE_ST_PROG_ERR) | (32'd1 << HCE_ST_LATE),
                   32'd1 << HCE_ST_PLAY_END, "both banks played");
      clear_flags('1);
    endtask

    task body();
      read_play_config();
      tones_both();
      for (int round = 0; round < 4; round++) begin
        rewrite_and_arm(round % 2, $urandom_range(128, 1), 1);
        rewrite_and_arm(round % 2, $urandom_range(128, 1), 0);
      end
      refill_and_arm(12 + $urandom_range(8));
      refill_and_arm(4);
      scoreboard.check(hits.exists("0") && hits.exists("1") && hits.exists("refill"),
                       "arm in the next clock for both flag values and after a refill");
      finish_path_checks();
    endtask
  endclass

  // ==========================================================================
  // cancel_race: cancel and stop at every clock up to the commit clock
  // ==========================================================================
  class hce_test_cancel_race extends hce_hostpath_test;
    int hold_hits[int];

    function new(hce_env env);
      super.new("cancel_race", env);
    endfunction

    virtual function longint clock_limit();
      return 200000;
    endfunction

    task cancel_at(int ahead, int lane, ref int hits[int]);
      hce_axi_item item;
      hce_axi_item cancel;
      longint      time_value;
      longint      commit_clock;
      bit          wins;
      wait_applied();
      time_value = plan(120, lane);
      host_commit($urandom_range(11), time_value, item);
      scoreboard.check(item.resp == PATH_OKAY, "commit for the cancel accepted");
      commit_clock = time_value / 4;
      write_at(commit_clock - ahead, HCE_REG_COMMIT_CTRL, 32'h8000_0000, cancel);
      wins = time_value >= 4 * cancel.accept_k + commit_lead;
      if (cancel.accept_k == commit_clock - ahead)
        hits[ahead] = 1;
      scoreboard.check(cancel.resp == PATH_OKAY, "cancel gives OKAY");
      if (!wins)
        pending_time = time_value;
      until_clock(commit_clock + 2);
      expect_flag(HCE_ST_COMMIT, !wins,
                  $sformatf("cancel %0d clocks before the commit clock, %0d samples ahead",
                            commit_clock - cancel.accept_k, time_value - 4 * cancel.accept_k));
      clear_flags('1);
    endtask

    task stop_at(int ahead, int lane, ref int hits[int]);
      hce_scenario scenario;
      hce_axi_item stop;
      longint      start_sample;
      longint      group_clock;
      longint      time_value;
      bit          kept;
      bit          pending;
      scenario = new();
      scenario.groups.push_back(make_group($urandom_range(4, 1), 4 * 100 + lane));
      scenario.groups.push_back(make_group(1, 4 * 400));
      scenario.groups[$].last_scenario = 1;
      scenario.chunk_groups.push_back(2);
      time_value = plan(2000, 0);
      write_ok(HCE_REG_COMMIT_LO, time_value[31:0]);
      write_ok(HCE_REG_COMMIT_HI, time_value[63:32]);
      load_chunk(scenario, 0, 0);
      arm_ok(0, scenario.records(0));
      clear_flags('1);
      start(start_sample);
      scenario.predict(start_sample, s_min);
      group_clock = scenario.groups[0].complete / 4;
      write_at(group_clock - ahead, HCE_REG_PLAY_CTRL, 1 << HCE_PLAY_STOP, stop);
      kept = scenario.groups[0].complete < 4 * stop.accept_k + commit_lead;
      if (stop.accept_k == group_clock - ahead)
        hits[ahead] = 1;
      scoreboard.check(stop.resp == PATH_OKAY, "stop gives OKAY");
      busy_after_stop(stop.accept_k, pending);
      until_clock(group_clock + 2);
      expect_flag(HCE_ST_COMMIT, kept,
                  $sformatf("stop %0d clocks before the group clock, %0d samples ahead",
                            group_clock - stop.accept_k,
                            scenario.groups[0].complete - 4 * stop.accept_k));
      expect_seq(pending ? PLAY_SEQ_PENDING : 0, "stopped");
      write_ok(HCE_REG_COMMIT_CTRL, 32'h8000_0000);
      clear_flags('1);
      until_clock(stop.accept_k + PATH_STOP_BUSY + 1);
    endtask

    // Host commits at the last clock of the hold after a stop and at the
    // first clock after it, with COMMIT_LO and COMMIT_HI written before
    task busy_after_stop(longint stop_k, output bit pending);
      hce_axi_item items[2];
      until_clock(stop_k + PATH_STOP_BUSY - 2);
      items[0] = fast.push_urgent(HCE_REG_COMMIT_CTRL, 32'h0000_0001);
      clocks(1);
      items[1] = fast.push_urgent(HCE_REG_COMMIT_CTRL, 32'h0000_0001);
      pending = 0;
      foreach (items[index]) begin
        wait_item(items[index]);
        if (items[index].accept_k - stop_k == PATH_STOP_BUSY + index)
          hold_hits[PATH_STOP_BUSY + index] = 1;
        scoreboard.check(items[index].resp == ((items[index].accept_k - stop_k <= PATH_STOP_BUSY)
                                               ? PATH_SLVERR : PATH_OKAY),
                         $sformatf("host commit %0d clocks after a stop",
                                   items[index].accept_k - stop_k));
        pending |= items[index].resp == PATH_OKAY;
      end
    endtask

    task body();
      int cancel_hits[int];
      int stop_hits[int];
      int boundary_hits[int];
      read_play_config();
      tones_both();
      // Every clock with a random lane, then the lead boundary itself:
      // 16 clocks ahead in lane 0 is exactly COMMIT_LEAD samples
      for (int attempt = 0; attempt < 3; attempt++)
        for (int ahead = 20; ahead >= 0; ahead--)
          if (!cancel_hits.exists(ahead))
            cancel_at(ahead, $urandom_range(3), cancel_hits);
      for (int attempt = 0; attempt < 3; attempt++)
        for (int ahead = 20; ahead >= 0; ahead--)
          if (!stop_hits.exists(ahead))
            stop_at(ahead, $urandom_range(3), stop_hits);
      for (int lane = 0; lane < 4; lane++) begin
        cancel_at(commit_lead / 4, lane, boundary_hits);
        cancel_at(commit_lead / 4 - 1, lane, boundary_hits);
        stop_at(commit_lead / 4, lane, boundary_hits);
        stop_at(commit_lead / 4 - 1, lane, boundary_hits);
      end
      scoreboard.check(cancel_hits.size() == 21,
                       $sformatf("cancel placed at %0d of the 21 clocks", cancel_hits.size()));
      scoreboard.check(stop_hits.size() == 21,
                       $sformatf("stop placed at %0d of the 21 clocks", stop_hits.size()));
      scoreboard.check(hold_hits.exists(PATH_STOP_BUSY) && hold_hits.exists(PATH_STOP_BUSY + 1),
                       "host commits at both ends of the hold after a stop");
      finish_path_checks();
    endtask
  endclass

  // ==========================================================================
  // read_queue: RAM read after write, reads on every clock, held RREADY
  // ==========================================================================
  class hce_test_read_queue extends hce_hostpath_test;
    function new(hce_env env);
      super.new("read_queue", env);
    endfunction

    function bit [14:0] register_address();
      case ($urandom_range(5))
        0: return HCE_REG_COUNT_LO;
        1: return HCE_REG_STATUS;
        2: return HCE_REG_SEQ_STATE;
        3: return hce_stage_addr($urandom_range(11), $urandom_range(15));
        4: return 15'($urandom_range(HCE_REG_TRIG_HI / 4) * 4);
        default: return hce_out_addr($urandom_range(1), 6'($urandom_range(10) * 4));
      endcase
    endfunction

    // Write accepted at k, read of the same word at k + distance
    task write_then_read(int distance, ref int hits[int]);
      hce_axi_item write_item;
      hce_axi_item read_item;
      bit [14:0]   addr;
      bit [31:0]   data;
      int words[$] = '{1, 3, 4, 5, 6, 7, 8, 12, 13, 14, 15};
      addr = play_ram_addr($urandom_range(1), $urandom_range(127),
                           words[$urandom_range(words.size() - 1)]);
      data = $urandom;
      fast.burst_wanted = 1;
      write_item = fast.push_urgent(addr, data);
      clocks(distance);
      read_item = fast.read_urgent(addr);
      wait_item(write_item);
      wait_item(read_item);
      fast.burst_wanted = 0;
      if (read_item.accept_k - write_item.accept_k == distance)
        hits[distance] = 1;
      scoreboard.check(read_item.rdata == data || read_item.accept_k < write_item.accept_k,
                       $sformatf("RAM read at clock %0d of a word written at %0d", read_item.accept_k,
                                 write_item.accept_k));
    endtask

    // Reads on every clock with RREADY low for hold clocks
    task held_reads(int count, int hold, bit ram);
      hce_axi_item items[$];
      int          accepted;
      fast.burst_wanted = 1;
      env.axi.r_pattern.held = 1;
      for (int index = 0; index < count; index++)
        items.push_back(env.axi.push_read(ram && $urandom_range(3) == 0
                                          ? play_ram_addr($urandom_range(1), $urandom_range(127),
                                                          $urandom_range(15))
                                          : register_address()));
      clocks(hold);
      foreach (items[index])
        if (items[index].accepted)
          accepted++;
      $display("RREADY low for %0d clocks: %0d of %0d reads accepted", hold, accepted, count);
      scoreboard.check(accepted <= PATH_READS_OUTSTANDING,
                       $sformatf("%0d reads accepted while RREADY is low", accepted));
      scoreboard.check(ram || accepted == PATH_READS_OUTSTANDING,
                       $sformatf("register reads fill the R queue (%0d)", accepted));
      env.axi.r_pattern.held = 0;
      foreach (items[index])
        wait_item(items[index]);
      fast.burst_wanted = 0;
      foreach (items[index])
        scoreboard.check(!items[index].abandoned && items[index].done, "read answered");
    endtask

    // Register reads and writes with BREADY and RREADY high, one a clock
    task back_to_back(int count);
      hce_axi_item reads[$];
      hce_axi_item writes[$];
      int          latency;
      int          response;
      bit          steady;
      fast.burst_wanted = 1;
      for (int index = 0; index < count; index++) begin
        reads.push_back(env.axi.push_read(register_address()));
        writes.push_back(env.axi.push_write(hce_stage_addr($urandom_range(11), HCE_W_RESERVED),
                                            $urandom));
      end
      foreach (reads[index])
        wait_item(reads[index]);
      foreach (writes[index]) begin
        wait_item(writes[index]);
        note_write(writes[index]);
      end
      fast.burst_wanted = 0;
      steady = 1;
      latency = reads[0].response_k - reads[0].accept_k;
      response = writes[0].response_k - writes[0].accept_k;
      for (int index = 1; index < count; index++) begin
        steady &= reads[index].accept_k == reads[index - 1].accept_k + 1;
        steady &= writes[index].accept_k == writes[index - 1].accept_k + 1;
        steady &= reads[index].response_k - reads[index].accept_k == latency;
        steady &= writes[index].response_k - writes[index].accept_k == response;
      end
      $display("measured: %0d register reads and %0d writes accepted from clock %0d to %0d, R handshake %0d and B handshake %0d clocks after acceptance",
               count, count, reads[0].accept_k, reads[count - 1].accept_k, latency, response);
      scoreboard.check(steady, "register reads and writes accepted on every clock at a fixed latency");
      scoreboard.check(latency == PATH_REGISTER_READ + 1,
                       $sformatf("register read data launched at E(k + %0d)", latency - 1));
    endtask

    task ram_reads(int count);
      hce_axi_item items[$];
      int          slowest;
      fast.burst_wanted = 1;
      for (int index = 0; index < count; index++)
        items.push_back(env.axi.push_read(play_ram_addr($urandom_range(1), $urandom_range(127),
                                                        $urandom_range(15))));
      foreach (items[index]) begin
        wait_item(items[index]);
        if (items[index].response_k - items[index].accept_k > slowest)
          slowest = items[index].response_k - items[index].accept_k;
      end
      fast.burst_wanted = 0;
      $display("measured: %0d scenario RAM reads, slowest answered %0d clocks after its AR handshake",
               count, slowest);
      scoreboard.check(slowest <= HCE_RAM_READ_BOUND + 1,
                       $sformatf("RAM reads within %0d clocks (%0d)", HCE_RAM_READ_BOUND, slowest));
    endtask

    task body();
      hce_axi_item items[$];
      int          hits[int];
      read_play_config();
      tones_both();

      // Every RAM word known before it is read
      fast.burst_wanted = 1;
      for (int record = 0; record < 256; record++)
        put_record(record / 128, record % 128, play_fixed($urandom_range(11)), items);
      settle_writes(items, "scenario RAM filled");
      fast.burst_wanted = 0;

      for (int round = 0; round < 20; round++)
        for (int distance = 0; distance < 3; distance++)
          write_then_read(distance, hits);
      scoreboard.check(hits.exists(0) && hits.exists(1) && hits.exists(2),
                       "RAM read in the clock of its write and the next two");
      back_to_back(64);
      ram_reads(64);
      held_reads(90, 60, 0);
      held_reads(90, 60, 1);
      for (int round = 0; round < 4; round++)
        held_reads($urandom_range(60, 10), $urandom_range(50, 5), 1);
      finish_path_checks();
    endtask
  endclass

  // ==========================================================================
  // bready_commit: host commits near the lead while BREADY is held low
  // ==========================================================================
  class hce_test_bready_commit extends hce_hostpath_test;
    function new(hce_env env);
      super.new("bready_commit", env);
    endfunction

    virtual function longint clock_limit();
      return 100000;
    endfunction

    // The commit is the tenth write while BREADY is low, so its handshake
    // waits for the credit of two responses. It is accepted about settle clocks after the
    // release, and its time is delta samples from the lead there.
    task held_commit(int settle, int delta, output hce_axi_item item, output longint error);
      hce_axi_item items[$];
      longint      release_k;
      longint      time_value;
      longint      hold;
      wait_applied();
      stage(0, fixed_tap(mu_delay($urandom_range(300), 0), random_gain(2000, 6000), 0, $urandom));
      hold = $urandom_range(60, 12);
      release_k = now() + hold;
      time_value = 4 * (release_k + settle) + commit_lead + delta;
      fast.burst_wanted = 1;
      env.axi.b_pattern.held = 1;
      items.push_back(env.axi.push_write(HCE_REG_COMMIT_LO, time_value[31:0]));
      items.push_back(env.axi.push_write(HCE_REG_COMMIT_HI, time_value[63:32]));
      for (int index = 0; index < 7; index++)
        items.push_back(env.axi.push_write(HCE_REG_IRQ_EN, 32'd0));
      item = env.axi.push_write(HCE_REG_COMMIT_CTRL, 32'h0000_0001);
      until_clock(release_k - 1);
      scoreboard.check(!item.accepted, "commit held back while BREADY is low");
      env.axi.b_pattern.held = 0;
      foreach (items[index])
        wait_item(items[index]);
      wait_item(item);
      fast.burst_wanted = 0;
      error = time_value - (4 * item.accept_k + commit_lead);
      scoreboard.check(item.resp == ((error >= 0) ? PATH_OKAY : PATH_SLVERR),
                       $sformatf("commit at %0d accepted at clock %0d, %0d samples from the lead",
                                 time_value, item.accept_k, error));
      if (item.resp == PATH_OKAY) begin
        apply_commit(time_value, 12'h001);
        pending_time = time_value;
      end
      $display("commit released at clock %0d, accepted at %0d, %0d samples from the lead: %s",
               release_k, item.accept_k, error, (item.resp == PATH_OKAY) ? "OKAY" : "SLVERR");
    endtask

    task body();
      hce_axi_item item;
      longint      error;
      int          settle;
      bit          seen_okay;
      bit          seen_late;
      read_play_config();
      tones_both();
      settle = 0;
      held_commit(settle, 40, item, error);
      settle = int'((40 - error) / 4);
      $display("commit accepted %0d clocks after the release of BREADY", settle);
      for (int trial = 0; trial < 24; trial++) begin
        held_commit(settle, $urandom_range(12) - 6, item, error);
        if (error >= 0 && error < 8)
          seen_okay = 1;
        if (error < 0 && error > -8)
          seen_late = 1;
      end
      scoreboard.check(seen_okay && seen_late, "held commits on both sides of the lead");
      clear_flags('1);
      finish_path_checks();
    endtask
  endclass

  // ==========================================================================
  // clear_window: events in each clock around a W1C clear
  // ==========================================================================
  class hce_test_clear_window extends hce_hostpath_test;
    function new(hce_env env);
      super.new("clear_window", env);
    endfunction

    virtual function longint clock_limit();
      return 150000;
    endfunction

    // COMMIT of a host commit at clock c, cleared by a write at c - ahead
    task commit_and_clear(int ahead, ref int hits[int]);
      hce_axi_item item;
      hce_axi_item clear;
      longint      time_value;
      longint      commit_clock;
      wait_applied();
      clear_flags('1);
      time_value = plan(120, $urandom_range(3));
      host_commit($urandom_range(11), time_value, item);
      pending_time = time_value;
      commit_clock = time_value / 4;
      write_at(commit_clock - ahead, HCE_REG_STATUS, 32'd1 << HCE_ST_COMMIT, clear);
      if (clear.accept_k == commit_clock - ahead)
        hits[ahead] = 1;
      until_clock(commit_clock + 1);
      expect_flag(HCE_ST_COMMIT, clear.accept_k < commit_clock,
                  $sformatf("clear %0d clocks before the commit clock",
                            commit_clock - clear.accept_k));
      clocks(12);
    endtask

    // LATE of a refused commit at k, cleared by a write at k + after or
    // at k + 1 when after is 0
    task refusal_and_clear(int after);
      hce_axi_item item;
      hce_axi_item clear;
      clear_flags('1);
      write_ok(HCE_REG_COMMIT_LO, 0);
      write_ok(HCE_REG_COMMIT_HI, 0);
      item = env.axi.push_write(HCE_REG_COMMIT_CTRL, 32'h0000_0001);
      clocks(after);
      clear = env.axi.push_write(HCE_REG_STATUS, 32'd1 << HCE_ST_LATE);
      wait_item(item);
      wait_item(clear);
      scoreboard.check(item.resp == PATH_SLVERR, "late commit refused");
      expect_flag(HCE_ST_LATE, 0, $sformatf("LATE of clock %0d cleared at clock %0d",
                                            item.accept_k, clear.accept_k));
    endtask

    // Group flags of one played group, cleared by a write at c - ahead
    task group_and_clear(int ahead, ref int hits[int]);
      hce_scenario scenario;
      hce_axi_item clear;
      longint      start_sample;
      longint      group_clock;
      bit [31:0]   flags;
      bit          cleared;
      scenario = new();
      scenario.groups.push_back(make_group($urandom_range(3, 1), 4 * 120 + $urandom_range(3)));
      scenario.groups[0].last_scenario = 1;
      scenario.chunk_groups.push_back(1);
      load_chunk(scenario, 0, 0);
      arm_ok(0, scenario.records(0));
      clear_flags('1);
      start(start_sample);
      scenario.predict(start_sample, s_min);
      group_clock = scenario.groups[0].complete / 4;
      flags = (32'd1 << HCE_ST_COMMIT) | (32'd1 << HCE_ST_BANK0_FREE) | (32'd1 << HCE_ST_PLAY_END);
      write_at(group_clock - ahead, HCE_REG_STATUS, flags, clear);
      if (clear.accept_k == group_clock - ahead)
        hits[ahead] = 1;
      cleared = clear.accept_k >= group_clock;
      until_clock(group_clock + 2);
      expect_flags(flags, cleared ? 32'd0 : flags,
                   $sformatf("group flags, clear %0d clocks before the group clock",
                             group_clock - clear.accept_k));
      clocks(20);
    endtask

    task body();
      int commit_hits[int];
      int group_hits[int];
      read_play_config();
      tones_both();
      write_ok(HCE_REG_IRQ_EN, (32'd1 << HCE_ST_COMMIT) | (32'd1 << HCE_ST_LATE)
                               | (32'd1 << HCE_ST_PLAY_END));
      for (int attempt = 0; attempt < 3; attempt++)
        for (int ahead = 8; ahead >= -2; ahead--)
          if (!commit_hits.exists(ahead))
            commit_and_clear(ahead, commit_hits);
      for (int after = 0; after < 6; after++)
        refusal_and_clear(after);
      for (int attempt = 0; attempt < 3; attempt++)
        for (int ahead = 8; ahead >= -2; ahead--)
          if (!group_hits.exists(ahead))
            group_and_clear(ahead, group_hits);
      scoreboard.check(commit_hits.size() == 11 && group_hits.size() == 11,
                       $sformatf("clears placed at %0d and %0d of 11 clocks", commit_hits.size(),
                                 group_hits.size()));
      finish_path_checks();
    endtask
  endclass

  // ==========================================================================
  // host_stress: random traffic on every channel against the model
  // ==========================================================================
  // Reads and writes of every register kind run with random valid delays,
  // long BREADY and RREADY holds and many requests in flight, while a
  // control thread commits, cancels, plays scenarios, refills banks during
  // playback and stops. Every response, read and DAC word is compared with
  // the model.
  class hce_test_host_stress extends hce_hostpath_test;
    bit          traffic_stop;
    bit          traffic_done;
    int unsigned kinds[string];
    longint      last_commit;

    function new(hce_env env);
      super.new("host_stress", env);
      last_commit = -1;
    endfunction

    virtual function longint clock_limit();
      return 150000;
    endfunction

    function bit [14:0] read_address();
      case ($urandom_range(9))
        0: return HCE_REG_STATUS;
        1: return HCE_REG_SEQ_STATE;
        2: return ($urandom_range(1) == 1) ? HCE_REG_COUNT_LO : HCE_REG_COUNT_HI;
        3: return hce_stage_addr($urandom_range(11), $urandom_range(15));
        4: return play_ram_addr($urandom_range(1), $urandom_range(127), $urandom_range(15));
        5: return hce_out_addr($urandom_range(1), 6'($urandom_range(10) * 4));
        6: return 15'($urandom_range(HCE_REG_TRIG_HI / 4) * 4);
        7: return 15'($urandom_range(HCE_REG_START_HI / 4, HCE_REG_COMMIT_LO / 4) * 4);
        8: return 15'($urandom);
        default: return HCE_REG_CLAMP;
      endcase
    endfunction

    // Writes that leave commits, playback and the RAM to the control thread
    function void random_write();
      bit [14:0] addr;
      bit [31:0] data;
      bit [3:0]  strb;
      string     kind;
      data = $urandom;
      strb = 4'hF;
      case ($urandom_range(11))
        0: begin
          addr = HCE_REG_STATUS;
          kind = "W1C STATUS";
        end
        1: begin
          addr = HCE_REG_CLAMP;
          kind = "W1C CLAMP";
        end
        2: begin
          addr = HCE_REG_IRQ_EN;
          kind = "IRQ_EN";
        end
        3: begin
          addr = hce_out_addr($urandom_range(1), HCE_OUT_ATTEN);
          data = $urandom_range(16'hA000, 16'h2000);
          kind = "ATTEN";
        end
        4: begin
          addr = hce_out_addr($urandom_range(1), HCE_OUT_NOISE_LEVEL);
          data = ($urandom_range(3) == 0) ? 32'd0 : {12'd0, 4'($urandom_range(6)), 16'($urandom)};
          kind = "NOISE_LEVEL";
        end
        5: begin
          addr = hce_out_addr($urandom_range(1), 6'($urandom_range(HCE_OUT_SEED3 / 4,
                                                                  HCE_OUT_SEED0 / 4) * 4));
          kind = "seed";
        end
        6: begin
          addr = hce_out_addr($urandom_range(1), ($urandom_range(1) == 1) ? HCE_OUT_SAT_CLEAR
                                                                         : HCE_OUT_NOISE_CTRL);
          data = 1;
          kind = "WT output";
        end
        7: begin
          addr = 15'($urandom_range(HCE_REG_TRIG_HI / 4) * 4);
          kind = "RO or unmapped";
        end
        8: begin
          addr = hce_stage_addr($urandom_range(11), HCE_W_RESERVED);
          strb = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
          kind = "staging";
        end
        9: begin
          addr = 15'($urandom);
          if (addr >= HCE_REG_SCEN_BASE || addr[14:2] == HCE_REG_PLAY_CTRL[14:2]
              || addr[14:2] == HCE_REG_BANK0_ARM[14:2] || addr[14:2] == HCE_REG_BANK1_ARM[14:2]
              || addr[14:2] == HCE_REG_COMMIT_CTRL[14:2] || addr[14:2] == HCE_REG_COMMIT_LO[14:2]
              || addr[14:2] == HCE_REG_COMMIT_HI[14:2] || addr[14:8] == hce_out_addr(0, 0) >> 8)
            addr = 15'h0FFC;
          kind = "random address";
        end
        10: begin
          addr = hce_out_addr($urandom_range(1), HCE_OUT_CTRL);
          data = $urandom_range(1);
          kind = "OUT_CTRL";
        end
        default: begin
          addr = HCE_REG_STATUS;
          data = 32'd1 << $urandom_range(10);
          kind = "W1C STATUS";
        end
      endcase
      kinds[kind]++;
      void'(env.axi.push_write(addr, data, strb));
    endfunction

    task traffic();
      traffic_done = 0;
      while (!traffic_stop) begin
        while (env.axi.write_queue.size() < 4)
          random_write();
        while (env.axi.read_queue.size() < 4) begin
          void'(env.axi.push_read(read_address()));
          kinds["read"]++;
        end
        clocks(1);
      end
      traffic_done = 1;
    endtask

    task stop_traffic();
      traffic_stop = 1;
      while (!traffic_done)
        @(env.stepped);
      while (env.axi.busy())
        @(env.stepped);
    endtask

    task start_traffic();
      traffic_stop = 0;
      fork
        traffic();
      join_none
    endtask

    // Host commits and cancels while playback is idle
    task commit_phase(int count);
      hce_axi_item item;
      longint      time_value;
      for (int index = 0; index < count; index++) begin
        time_value = plan($urandom_range(180, 40), $urandom_range(3));
        host_commit($urandom_range(11), time_value, item);
        kinds["commit"]++;
        if (item.resp == PATH_OKAY)
          last_commit = time_value;
        if ($urandom_range(2) == 0) begin
          write(HCE_REG_COMMIT_CTRL, 32'h8000_0000, item);
          kinds["cancel"]++;
        end
        clocks($urandom_range(120));
      end
    endtask

    // A scenario of several chunks played while the banks are refilled;
    // the last chunk may be cut by a stop
    task play_phase(int chunks, bit stop_early);
      hce_scenario   scenario;
      hce_play_group group;
      hce_axi_item   items[$];
      hce_axi_item   arm_item;
      hce_axi_item   stop;
      longint        start_sample;
      longint        offset;
      int            records;
      // Banks left armed by an underrun are taken back first
      write(HCE_REG_PLAY_CTRL, 1 << HCE_PLAY_STOP, stop);
      if (last_commit >= 0)
        until_clock(last_commit / 4 + 2);
      scenario = new();
      offset = 0;
      for (int chunk = 0; chunk < chunks; chunk++) begin
        scenario.chunk_groups.push_back(0);
        records = $urandom_range(24, 6);
        for (int left = records; left > 0; left -= group.size()) begin
          offset += s_min + $urandom_range(900, 300);
          group = make_group((left < 4) ? left : $urandom_range(4, 1), offset);
          scenario.groups.push_back(group);
          scenario.chunk_groups[chunk]++;
        end
      end
      scenario.groups[$].last_scenario = 1;
      load_chunk(scenario, 0, 0, 0);
      arm_ok(0, scenario.records(0));
      if (chunks > 1) begin
        load_chunk(scenario, 1, 1, 0);
        arm_ok(1, scenario.records(1));
      end
      start(start_sample);
      kinds["start"]++;
      scenario.predict(start_sample, s_min);

      // Bank b is refilled once its chunk has played out
      for (int chunk = 2; chunk < chunks; chunk++) begin
        until_clock(scenario.chunk_end(chunk - 2) / 4 + 1);
        items.delete();
        put_chunk(scenario, chunk, chunk % 2, items);
        arm_item = env.axi.push_write(play_arm_addr(chunk % 2), scenario.records(chunk));
        items.push_back(arm_item);
        foreach (items[index])
          wait_item(items[index]);
        kinds["refill"]++;
        $display("chunk %0d refilled by clock %0d, %0d samples before bank %0d ends", chunk,
                 arm_item.accept_k, scenario.chunk_end(chunk - 1) - 4 * arm_item.accept_k,
                 (chunk - 1) % 2);
      end

      if (stop_early) begin
        until_clock((scenario.groups[$].complete - 300 - $urandom_range(200)) / 4);
        write(HCE_REG_PLAY_CTRL, 1 << HCE_PLAY_STOP, stop);
        kinds["stop"]++;
        until_clock(stop.accept_k + PATH_STOP_BUSY + 2);
      end else begin
        until_clock(scenario.groups[$].complete / 4 + 4);
      end
      forget_staging();
    endtask

    task body();
      read_play_config();
      tones_both();
      env.axi.set_stress(1, 3, 16);
      start_traffic();
      for (int round = 0; round < 4; round++) begin
        env.axi.set_stress(1, (round % 2 == 0) ? 0 : 3, 16);
        commit_phase(6);
        play_phase($urandom_range(5, 3), round % 2);
      end
      stop_traffic();
      env.axi.set_stress(0);
      foreach (kinds[kind])
        $display("host_stress: %0d %s", kinds[kind], kind);
      $display("host_stress: writes with AW first %0d, W first %0d, both in one clock %0d",
               env.axi.address_first, env.axi.data_first, env.axi.together);
      scoreboard.check(env.axi.address_first > 0 && env.axi.data_first > 0 && env.axi.together > 0,
                       "AW and W offered in either order and together");
      scoreboard.check(kinds.exists("refill") && kinds.exists("stop") && kinds.exists("cancel")
                       && kinds.exists("W1C STATUS") && kinds.exists("read"),
                       "every request kind issued");
      finish_path_checks();
    endtask
  endclass

  // ==========================================================================
  // stop_late: a late group whose time or limit lies at a stop's lead
  // ==========================================================================
  // Group 0 is in time and done before the stop, group 1 is late and
  // completes at the limit S_MIN after group 0. A stop keeps group 1, which
  // then sets LATE, only when that limit is below the lead boundary
  // 4k + COMMIT_LEAD, whatever its own time.
  class hce_test_stop_late extends hce_hostpath_test;
    int hits[string];

    function new(hce_env env);
      super.new("stop_late", env);
    endfunction

    virtual function longint clock_limit();
      return 60000;
    endfunction

    // Small gains, so that no tap set can saturate an output
    function hce_play_group quiet_group(int size, longint offset);
      hce_play_group group;
      hce_tap_record record;
      int            taps[$];
      int            tap;
      group = new();
      group.offset = offset;
      for (int index = 0; index < size; index++) begin
        do
          tap = $urandom_range(11);
        while (tap inside {taps});
        taps.push_back(tap);
        record = fixed_tap(mu_delay($urandom_range(400), $urandom_range(16'hFFFF)),
                           random_gain(200, 600), random_gain(0, 300), $urandom);
        record.control_tap = 4'(tap);
        group.records.push_back(record);
      end
      return group;
    endfunction

    // Stop planned with group 1's time at time_from and its limit at
    // limit_from samples from the lead boundary
    task stop_case(int time_from, int limit_from);
      hce_scenario scenario;
      hce_axi_item stop;
      longint      start_sample;
      longint      stop_clock;
      longint      boundary;
      longint      limit;
      longint      time_value;
      bit          late_kept;
      bit          applied;
      bit [31:0]   expected;
      string       what;
      int          ahead;

      // Stop planned at S0 / 4 + ahead, boundary S0 + 4 * ahead + COMMIT_LEAD
      ahead = 64 + $urandom_range(15);
      scenario = new();
      scenario.groups.push_back(quiet_group($urandom_range(3, 1),
                                            4 * ahead + commit_lead + limit_from - s_min));
      scenario.groups.push_back(quiet_group($urandom_range(3, 1),
                                            4 * ahead + commit_lead + time_from));
      scenario.groups.push_back(quiet_group(1, scenario.groups[1].offset + 2000));
      scenario.groups[$].last_scenario = 1;
      scenario.chunk_groups.push_back(3);
      load_chunk(scenario, 0, 0);
      arm_ok(0, scenario.records(0));
      clear_flags('1);
      start(start_sample);
      scenario.predict(start_sample, s_min);
      scoreboard.check(!scenario.groups[0].late && scenario.groups[1].late,
                       "group 0 in time and group 1 late");

      write_at(start_sample / 4 + ahead, HCE_REG_PLAY_CTRL, 1 << HCE_PLAY_STOP, stop);
      scoreboard.check(stop.resp == PATH_OKAY, "stop gives OKAY");
      stop_clock = stop.accept_k;
      boundary = 4 * stop_clock + commit_lead;
      limit = scenario.groups[1].complete;
      time_value = scenario.groups[1].time_value;
      applied = scenario.groups[0].complete < boundary;
      late_kept = limit < boundary;
      what = $sformatf("stop at clock %0d, late group time %0d and limit %0d from the boundary",
                       stop_clock, time_value - boundary, limit - boundary);
      $display("%s: LATE %0d", what, late_kept);
      if (time_value - boundary == time_from && limit - boundary == limit_from)
        hits[$sformatf("%0d %0d", time_from, limit_from)] = 1;

      if (late_kept && limit / 4 > now() + 3)
        expect_flag(HCE_ST_LATE, 0, {what, ", before the limit"}, limit / 4);
      until_clock(((limit / 4 > stop_clock + PATH_STOP_BUSY) ? limit / 4 : stop_clock + PATH_STOP_BUSY)
                  + 8);
      expected = (32'd1 << HCE_ST_BANK0_FREE) | ({31'd0, applied} << HCE_ST_COMMIT)
               | ({31'd0, late_kept} << HCE_ST_LATE);
      expect_flags(32'h0000_07FF, expected, what);
      expect_seq(0, what);
      if (applied)
        apply_group(scenario.groups[0]);
    endtask

    task body();
      int cases[$][2];
      read_play_config();
      tones_both();
      write_ok(HCE_REG_IRQ_EN, (32'd1 << HCE_ST_LATE) | (32'd1 << HCE_ST_COMMIT)
                               | (32'd1 << HCE_ST_BANK0_FREE));

      // Limit one inside the lead, at the boundary and outside it, with the
      // group's time one sample either side of the boundary and on it
      cases.push_back('{-2, -1});
      cases.push_back('{-$urandom_range(100, 3), -1});
      cases.push_back('{-$urandom_range(100, 30), -$urandom_range(20, 2)});
      cases.push_back('{-1, 0});
      cases.push_back('{-1, $urandom_range(60, 1)});
      cases.push_back('{-$urandom_range(120, 2), 1});
      cases.push_back('{-$urandom_range(60, 20), $urandom_range(60, 2)});
      cases.push_back('{0, $urandom_range(60, 1)});
      cases.push_back('{1, $urandom_range(60, 2)});
      foreach (cases[index])
        for (int attempt = 0; attempt < 4; attempt++) begin
          stop_case(cases[index][0], cases[index][1]);
          if (hits.exists($sformatf("%0d %0d", cases[index][0], cases[index][1])))
            break;
        end
      scoreboard.check(hits.size() == cases.size(),
                       $sformatf("stop placed for %0d of the %0d cases", hits.size(), cases.size()));
      finish_path_checks();
    endtask
  endclass

  // ==========================================================================
  // stop_hold: command writes with a second refusal in the hold after a stop
  // ==========================================================================
  // In the clocks after a stop that ended running playback every command
  // write is refused as busy ahead of any other refusal, so BUSY is set and
  // PROG_ERR and LATE are not.
  class hce_test_stop_hold extends hce_hostpath_test;
    int hits[string];

    function new(hce_env env);
      super.new("stop_hold", env);
    endfunction

    virtual function longint clock_limit();
      return 60000;
    endfunction

    function bit [3:0] partial_strobe();
      bit [3:0] strb;
      do
        strb = 4'($urandom);
      while (strb == 4'hF);
      return strb;
    endfunction

    // Write of one kind, refused for another reason outside the hold
    function hce_axi_item command(string kind);
      case (kind)
        "staging":         return env.axi.push_write(hce_stage_addr($urandom_range(11),
                                                                    $urandom_range(15)), $urandom);
        "staging strobe":  return env.axi.push_write(hce_stage_addr($urandom_range(11),
                                                                    $urandom_range(15)), $urandom,
                                                     partial_strobe());
        "RAM":             return env.axi.push_write(play_ram_addr($urandom_range(1),
                                                                   $urandom_range(127),
                                                                   $urandom_range(15)), $urandom);
        "RAM strobe":      return env.axi.push_write(play_ram_addr($urandom_range(1),
                                                                   $urandom_range(127),
                                                                   $urandom_range(15)), $urandom,
                                                     partial_strobe());
        "arm count 0":     return env.axi.push_write(HCE_REG_BANK0_ARM, 0);
        "arm count 200":   return env.axi.push_write(HCE_REG_BANK1_ARM, 200);
        "start unarmed":   return env.axi.push_write(HCE_REG_PLAY_CTRL, 1);
        default:           return env.axi.push_write(HCE_REG_COMMIT_CTRL, 32'h0000_0001);
      endcase
    endfunction

    task held_write(string kind, int after);
      hce_scenario scenario;
      hce_axi_item stop;
      hce_axi_item item;
      longint      start_sample;
      longint      distance;
      string       what;
      scenario = new();
      scenario.groups.push_back(quiet_group(1, 4000));
      scenario.groups[0].last_scenario = 1;
      scenario.chunk_groups.push_back(1);
      load_chunk(scenario, 0, 0);
      arm_ok(0, scenario.records(0));
      write_ok(HCE_REG_COMMIT_LO, 0);
      write_ok(HCE_REG_COMMIT_HI, 0);
      clear_flags('1);
      start(start_sample);
      clocks(10);

      fast.burst_wanted = 1;
      stop = fast.push_urgent(HCE_REG_PLAY_CTRL, 1 << HCE_PLAY_STOP);
      if (after > 1) begin
        while (!stop.accepted)
          @(env.stepped);
        if (after > 2)
          clocks(after - 2);
      end
      item = command(kind);
      wait_item(stop);
      wait_item(item);
      fast.burst_wanted = 0;
      distance = item.accept_k - stop.accept_k;
      what = $sformatf("%s write %0d clocks after a stop", kind, distance);
      if (distance >= 1 && distance <= PATH_STOP_BUSY) begin
        hits[kind]++;
        scoreboard.check(item.resp == PATH_SLVERR, {what, " refused"});
        // A partial strobe is refused ahead of the hold and sets no flag
        expect_flags((32'd1 << HCE_ST_BUSY) | (32'd1 << HCE_ST_PROG_ERR) | (32'd1 << HCE_ST_LATE),
                     (kind == "staging strobe" || kind == "RAM strobe") ? 32'd0
                                                                         : 32'd1 << HCE_ST_BUSY,
                     what);
      end
      $display("%s: %s", what, (item.resp == PATH_OKAY) ? "OKAY" : "SLVERR");
      until_clock(stop.accept_k + PATH_STOP_BUSY + 4);
      forget_staging();
    endtask

    // Small gains, so that no tap set can saturate an output
    function hce_play_group quiet_group(int size, longint offset);
      hce_play_group group;
      hce_tap_record record;
      group = new();
      group.offset = offset;
      for (int index = 0; index < size; index++) begin
        record = fixed_tap(mu_delay($urandom_range(400), $urandom_range(16'hFFFF)),
                           random_gain(200, 600), random_gain(0, 300), $urandom);
        record.control_tap = 4'(index);
        group.records.push_back(record);
      end
      return group;
    endfunction

    task body();
      string kinds[$] = '{"staging", "staging strobe", "RAM", "RAM strobe", "arm count 0",
                          "arm count 200", "start unarmed", "late commit"};
      read_play_config();
      tones_both();
      write_ok(HCE_REG_IRQ_EN, (32'd1 << HCE_ST_BUSY) | (32'd1 << HCE_ST_PROG_ERR)
                               | (32'd1 << HCE_ST_LATE));
      foreach (kinds[index]) begin
        held_write(kinds[index], 1);
        held_write(kinds[index], $urandom_range(PATH_STOP_BUSY, 2));
      end
      foreach (kinds[index])
        scoreboard.check(hits[kinds[index]] == 2,
                         $sformatf("%s written twice in the hold (%0d)", kinds[index],
                                   hits[kinds[index]]));
      finish_path_checks();
    endtask
  endclass

  // ==========================================================================
  // stop_drain and stop_drain_random: stops while a group is fetched
  // ==========================================================================
  // Bank 0 is played, stopped stop_after clocks after its start and started
  // again in the first clocks after the hold, link after link. The writes
  // and reads of a chain go back to back, one of each a clock, so a stop
  // can meet the fetch of a 12-record group in any of its clocks. Besides
  // the model comparison, every response and every STATUS, SEQ_STATE,
  // START_LO and staging read is predicted here from the acceptance clocks.
  localparam bit [31:0] DRAIN_STATUS_MASK = (32'd1 << HCE_ST_LATE) | (32'd1 << HCE_ST_BUSY)
                                          | (32'd1 << HCE_ST_PROG_ERR) | (32'd1 << HCE_ST_UNDERRUN)
                                          | (32'd1 << HCE_ST_COMMIT) | (32'd1 << HCE_ST_BANK0_FREE)
                                          | (32'd1 << HCE_ST_BANK1_FREE)
                                          | (32'd1 << HCE_ST_PLAY_END);
  localparam int DRAIN_STOP_OFFSETS = 21;

  // Write in the first clock after the hold
  localparam int DRAIN_ARM       = 0;
  localparam int DRAIN_START     = 1;
  localparam int DRAIN_STOP      = 2;
  localparam int DRAIN_COMMIT    = 3;
  localparam int DRAIN_STAGING   = 4;
  localparam int DRAIN_RAM       = 5;
  localparam int DRAIN_HOLD_STOP = 6;
  localparam int DRAIN_KINDS     = 7;

  function automatic string drain_kind_name(int kind);
    case (kind)
      DRAIN_ARM:       return "arm";
      DRAIN_START:     return "unarmed start";
      DRAIN_STOP:      return "second stop";
      DRAIN_COMMIT:    return "host commit";
      DRAIN_STAGING:   return "staging record";
      DRAIN_RAM:       return "RAM word";
      default:         return "arm after a stop in the hold";
    endcase
  endfunction

  class hce_drain_link;
    rand int stop_after;
    rand int after_hold;
    rand bit arm_bank1;
    rand bit busy_fillers;
    int      first_group_size;
    longint  start_k;
    longint  stop_k;
    longint  after_k;
    bit      running;

    constraint c_stop {
      stop_after inside {[0:DRAIN_STOP_OFFSETS - 1]};
      stop_after dist {0 :/ 4, [1:3] :/ 30, [4:20] :/ 66};
    }
    constraint c_after {
      after_hold inside {[0:DRAIN_KINDS - 1]};
      after_hold dist {DRAIN_ARM :/ 35, DRAIN_START :/ 10, DRAIN_STOP :/ 10,
                       DRAIN_COMMIT :/ 10, DRAIN_STAGING :/ 10, DRAIN_RAM :/ 10,
                       DRAIN_HOLD_STOP :/ 15};
    }
    constraint c_bank1 {
      arm_bank1 dist {0 :/ 70, 1 :/ 30};
    }

    function void set(int stop_after, int after_hold, bit arm_bank1 = 0);
      this.stop_after = stop_after;
      this.after_hold = after_hold;
      this.arm_bank1 = arm_bank1;
      busy_fillers = 0;
    endfunction

    function string describe();
      return $sformatf("stop %0d clocks after the start, first group of %0d records, then %s",
                       stop_after, first_group_size, drain_kind_name(after_hold));
    endfunction
  endclass

  virtual class hce_drain_test extends hce_hostpath_test;
    hce_scenario   scenario;
    int            bank1_records;
    hce_drain_link links[$];
    hce_axi_item   slots[$];
    string         roles[$];
    int            slot_link[$];
    hce_axi_item   reads[$];
    longint        push_k;
    int            hits[string];
    int            placed[int];
    int            placed_full[int];

    // State of the specification, stepped one clock at a time
    bit            spec_running;
    longint        spec_start;
    longint        spec_busy_until;
    bit            spec_owned[2];
    bit            spec_pending;
    longint        spec_pending_time;
    bit [31:0]     spec_commit_lo;
    bit [31:0]     spec_commit_hi;
    bit [31:0]     spec_flags;
    bit            spec_flags_known;
    bit            spec_started;
    bit [31:0]     spec_staging[12][16];
    bit            spec_staging_known;
    bit            group_open[$];
    longint        group_clock[$];
    bit            group_late[$];
    int unsigned   predicted_writes;
    int unsigned   predicted_reads;

    function new(string name, hce_env env);
      super.new(name, env);
    endfunction

    virtual function longint clock_limit();
      return 200000;
    endfunction

    // ------------------------------------------------------------------------
    // Scenario
    // ------------------------------------------------------------------------
    // A stop can meet only groups 0 and 1. Group 2 and the closing group
    // lie beyond every stop of a chain, so no bank ever ends.
    task load_scenario(int size0, longint offset0, int size1, longint offset1, int size2);
      hce_axi_item   items[$];
      hce_play_group group;
      scenario = new();
      scenario.groups.push_back(make_group(size0, offset0));
      scenario.groups.push_back(make_group(size1, offset1));
      scenario.groups.push_back(make_group(size2, 4 * 400 + $urandom_range(3)));
      group = make_group(1, 4 * 450 + $urandom_range(3));
      group.last_scenario = 1;
      scenario.groups.push_back(group);
      scenario.chunk_groups.push_back(4);
      load_chunk(scenario, 0, 0);

      // A one-group chunk for bank 1, armed by some links
      bank1_records = $urandom_range(12, 1);
      group = make_group(bank1_records, 0);
      group.last_scenario = 1;
      seal(group);
      fast.burst_wanted = 1;
      foreach (group.records[index])
        put_record(1, index, group.records[index], items);
      settle_writes(items, "bank 1 chunk");
      fast.burst_wanted = 0;
      $display("scenario: groups of %0d, %0d and %0d records at %0d, %0d and %0d, bank 1 %0d records",
               size0, size1, size2, offset0, offset1, scenario.groups[2].offset, bank1_records);
    endtask

    // ------------------------------------------------------------------------
    // Chain of writes
    // ------------------------------------------------------------------------
    function void add(bit [14:0] addr, bit [31:0] data, string role, int link);
      slots.push_back(env.axi.push_write(addr, data));
      roles.push_back(role);
      slot_link.push_back(link);
    endfunction

    // Clock at which a slot will be accepted at the latest, for commit times
    function longint slot_clock(int slot);
      return push_k + 6 + slot;
    endfunction

    function bit [14:0] random_stage_addr();
      return hce_stage_addr($urandom_range(11), $urandom_range(15));
    endfunction

    // Records of bank 1 past its chunk
    function bit [14:0] spare_ram_addr();
      return play_ram_addr(1, HCE_SCEN_BANK_RECORDS - 1, $urandom_range(15));
    endfunction

    // Command writes, refused in the hold and, but for the arm, refused
    // or harmless outside it
    function void add_command(int link, string role);
      case ($urandom_range(6))
        0: add(random_stage_addr(), $urandom, role, link);
        1: add(spare_ram_addr(), $urandom, role, link);
        2: add(HCE_REG_BANK0_ARM, ($urandom_range(1) == 1) ? 0 : 200, role, link);
        3: add(HCE_REG_PLAY_CTRL, 1, role, link);
        4: add(HCE_REG_COMMIT_CTRL, {20'd0, 12'($urandom)}, role, link);
        5: add(HCE_REG_BANK1_ARM, bank1_records, role, link);
        default: add(HCE_REG_BANK0_ARM, scenario.records(0), role, link);
      endcase
    endfunction

    function void add_quiet(int link, string role);
      case ($urandom_range(3))
        0: add(HCE_REG_STATUS, 32'd1 << $urandom_range(10), role, link);
        1: add(HCE_REG_COMMIT_CTRL, 32'h8000_0000, role, link);
        default: add(HCE_REG_IRQ_EN, 32'($urandom) & 32'h0000_07FF, role, link);
      endcase
    endfunction

    // Writes while the playback runs, before its stop
    function void add_running(int link, bit busy_fillers);
      if (!busy_fillers || $urandom_range(1) == 0) begin
        add_quiet(link, "running");
        return;
      end
      case ($urandom_range(4))
        0: add(random_stage_addr(), $urandom, "running", link);
        1: add(play_ram_addr(0, $urandom_range(scenario.records(0) - 1), $urandom_range(15)),
               $urandom, "running", link);
        2: add(HCE_REG_PLAY_CTRL, 1, "running", link);
        3: add(HCE_REG_BANK0_ARM, 200, "running", link);
        default: add(HCE_REG_COMMIT_CTRL, 32'h0000_0001, "running", link);
      endcase
    endfunction

    // Fillers up to a clock, so that a pending commit has taken effect
    // before the next start
    function void fill_until(int link, longint clock);
      while (slot_clock(slots.size()) - 4 <= clock)
        add(HCE_REG_IRQ_EN, 32'($urandom) & 32'h0000_07FF, "wait", link);
    endfunction

    // One link: start, stop, hold, the write after the hold. The arm of
    // the link is left out when the last link armed bank 0 after its hold.
    function void add_link(int link, bit armed);
      hce_drain_link item;
      hce_tap_record record;
      longint        time_value;
      int            tap;
      int            stop_slot;
      int            second_stop;
      item = links[link];
      item.first_group_size = scenario.groups[0].size();
      if (!armed)
        add(HCE_REG_BANK0_ARM, scenario.records(0), "arm", link);
      if (item.arm_bank1)
        add(HCE_REG_BANK1_ARM, bank1_records, "arm bank 1", link);
      if (item.stop_after == 0) begin
        add(HCE_REG_PLAY_CTRL, (1 << HCE_PLAY_STOP) | 1, "start and stop", link);
      end else begin
        add(HCE_REG_PLAY_CTRL, 1, "start", link);
        for (int index = 1; index < item.stop_after; index++)
          add_running(link, item.busy_fillers);
        add(HCE_REG_PLAY_CTRL, 1 << HCE_PLAY_STOP, "stop", link);
      end
      stop_slot = slots.size() - 1;

      // Hold: commit time written at +13 and +14, a command write at +15
      second_stop = (item.after_hold == DRAIN_HOLD_STOP) ? $urandom_range(PATH_STOP_BUSY - 1, 1)
                                                          : 0;
      time_value = 4 * slot_clock(stop_slot + PATH_STOP_BUSY + 1
                                  + ((item.after_hold == DRAIN_STAGING) ? 16 : 0))
                   + commit_lead + $urandom_range(40);
      for (int after = 1; after < PATH_STOP_BUSY; after++) begin
        if (item.stop_after == 0)
          add(random_stage_addr(), $urandom, "after the stop", link);
        else if (after == second_stop)
          add(HCE_REG_PLAY_CTRL, 1 << HCE_PLAY_STOP, "stop in the hold", link);
        else if (after == PATH_STOP_BUSY - 2 && item.after_hold inside {DRAIN_COMMIT, DRAIN_STAGING})
          add(HCE_REG_COMMIT_LO, time_value[31:0], "hold", link);
        else if (after == PATH_STOP_BUSY - 1 && item.after_hold inside {DRAIN_COMMIT, DRAIN_STAGING})
          add(HCE_REG_COMMIT_HI, time_value[63:32], "hold", link);
        else if ($urandom_range(1) == 0)
          add_command(link, "hold");
        else
          add_quiet(link, "hold");
      end
      if (item.stop_after == 0)
        add(random_stage_addr(), $urandom, "after the stop", link);
      else
        add_command(link, "last of the hold");

      // First clock after the hold
      case (item.after_hold)
        DRAIN_ARM, DRAIN_HOLD_STOP: add(HCE_REG_BANK0_ARM, scenario.records(0), "after", link);
        DRAIN_START: add(HCE_REG_PLAY_CTRL, 1, "after", link);
        DRAIN_STOP: add(HCE_REG_PLAY_CTRL, 1 << HCE_PLAY_STOP, "after", link);
        DRAIN_COMMIT: begin
          add(HCE_REG_COMMIT_CTRL, {20'd0, 12'($urandom)}, "after", link);
          fill_until(link, time_value / 4 + 1);
        end
        DRAIN_STAGING: begin
          tap = $urandom_range(11);
          record = play_fixed(tap);
          add(hce_stage_addr(tap, HCE_W_CONTROL), record.word(HCE_W_CONTROL), "after", link);
          for (int word = 1; word < 16; word++)
            add(hce_stage_addr(tap, word), record.word(word), "staging", link);
          add(HCE_REG_COMMIT_CTRL, 32'd1 << tap, "staged commit", link);
          fill_until(link, time_value / 4 + 1);
        end
        default: add(play_ram_addr(0, 0, HCE_W_DELAY_LO), $urandom, "after", link);
      endcase
    endfunction

    // Register reads, one a clock, alongside the writes
    function void add_reads(int count);
      bit [14:0] addr;
      for (int index = 0; index < count; index++) begin
        case ($urandom_range(19))
          0, 1, 2, 3, 4, 5, 6, 7, 8: addr = HCE_REG_STATUS;
          9, 10, 11, 12, 13, 14, 15: addr = HCE_REG_SEQ_STATE;
          16: addr = HCE_REG_START_LO;
          default: addr = random_stage_addr();
        endcase
        reads.push_back(env.axi.push_read(addr));
      end
    endfunction

    // ------------------------------------------------------------------------
    // Prediction from the specification
    // ------------------------------------------------------------------------
    function int refuse(int flag);
      spec_flags[flag] = 1'b1;
      return HCE_RESP_SLVERR;
    endfunction

    function bit command_write(bit [14:0] addr, bit [31:0] data);
      if (addr == HCE_REG_COMMIT_CTRL)
        return !data[31];
      if (addr == HCE_REG_PLAY_CTRL)
        return data[1:0] != 2'b00 && !data[HCE_PLAY_STOP];
      return addr == HCE_REG_BANK0_ARM || addr == HCE_REG_BANK1_ARM || addr >= HCE_REG_SCEN_BASE
             || (addr >= HCE_REG_STAGE_BASE && addr <= HCE_REG_STAGE_END);
    endfunction

    function void spec_play_start(longint k);
      spec_running = 1;
      spec_start = 4 * k;
      spec_started = 1;
      spec_clear_staging();
      scenario.predict(spec_start, s_min);
      group_open.delete();
      group_clock.delete();
      group_late.delete();
      foreach (scenario.groups[index]) begin
        group_open.push_back(1);
        group_clock.push_back(scenario.groups[index].complete / 4);
        group_late.push_back(scenario.groups[index].late);
      end
    endfunction

    // A group completing inside the stop's lead is kept, the rest dropped
    function void spec_stop(longint k);
      if (spec_running) begin
        spec_busy_until = k + PATH_STOP_BUSY;
        foreach (scenario.groups[index])
          if (group_open[index] && scenario.groups[index].complete >= 4 * k + commit_lead)
            group_open[index] = 0;
        spec_running = 0;
        spec_clear_staging();
      end
      for (int bank = 0; bank < 2; bank++)
        if (spec_owned[bank]) begin
          spec_owned[bank] = 0;
          spec_flags[play_free_bit(bank)] = 1'b1;
        end
    endfunction

    // Reserved bits of a record word read as zero
    function bit [31:0] record_word_mask(int word);
      case (word)
        HCE_W_CONTROL:                return 32'hC00F_017F;
        HCE_W_DELAY_HI:               return 32'h001F_FFFF;
        HCE_W_RAMP:                   return 32'h0000_FFFF;
        HCE_W_OFFSET0, HCE_W_OFFSET1: return 32'h000F_FFFF;
        default:                      return 32'hFFFF_FFFF;
      endcase
    endfunction

    function void spec_clear_staging();
      spec_staging_known = 1;
      for (int tap = 0; tap < 12; tap++)
        for (int word = 0; word < 16; word++)
          spec_staging[tap][word] = '0;
    endfunction

    // Events of output clock k, ahead of the requests of k
    function void spec_events(longint k);
      foreach (group_open[index])
        if (group_open[index] && group_clock[index] == k) begin
          group_open[index] = 0;
          spec_flags[group_late[index] ? HCE_ST_LATE : HCE_ST_COMMIT] = 1'b1;
          scoreboard.check(index < scenario.groups.size() - 2,
                           $sformatf("group %0d completes at clock %0d, inside the planned stops",
                                     index, k));
        end
      if (spec_pending && spec_pending_time / 4 == k) begin
        spec_pending = 0;
        spec_flags[HCE_ST_COMMIT] = 1'b1;
      end
    endfunction

    function int spec_write(longint k, bit [14:0] addr, bit [31:0] data);
      longint time_value;
      int     bank;
      int     count;
      int     record;
      int     word;
      if (command_write(addr, data) && k <= spec_busy_until)
        return refuse(HCE_ST_BUSY);
      if (addr == HCE_REG_STATUS) begin
        if (data == 32'h0000_07FF)
          spec_flags_known = 1;
        spec_flags &= ~data;
        return HCE_RESP_OKAY;
      end
      if (addr == HCE_REG_COMMIT_LO)
        spec_commit_lo = data;
      if (addr == HCE_REG_COMMIT_HI)
        spec_commit_hi = data;
      if (addr == HCE_REG_PLAY_CTRL) begin
        if (data[HCE_PLAY_STOP]) begin
          spec_stop(k);
          return HCE_RESP_OKAY;
        end
        if (data[1:0] == 2'b00)
          return HCE_RESP_OKAY;
        if (spec_running || !spec_owned[0])
          return refuse(HCE_ST_PROG_ERR);
        if (spec_pending)
          return refuse(HCE_ST_BUSY);
        scoreboard.check(data[0], "no arm for the trigger in a chain");
        spec_play_start(k);
        return HCE_RESP_OKAY;
      end
      if (addr == HCE_REG_BANK0_ARM || addr == HCE_REG_BANK1_ARM) begin
        bank = (addr == HCE_REG_BANK1_ARM) ? 1 : 0;
        count = data[7:0];
        if (spec_owned[bank] || count == 0 || count > HCE_SCEN_BANK_RECORDS)
          return refuse(HCE_ST_PROG_ERR);
        if (!ram[HCE_SCEN_BANK_RECORDS * bank + count - 1][HCE_W_CONTROL][HCE_C_LAST_GROUP])
          return refuse(HCE_ST_PROG_ERR);
        spec_owned[bank] = 1;
        return HCE_RESP_OKAY;
      end
      if (addr == HCE_REG_COMMIT_CTRL) begin
        time_value = {spec_commit_hi, spec_commit_lo};
        if (data[31]) begin
          if (spec_pending && spec_pending_time >= 4 * k + commit_lead)
            spec_pending = 0;
          return HCE_RESP_OKAY;
        end
        if (spec_running)
          return refuse(HCE_ST_PROG_ERR);
        if (spec_pending)
          return refuse(HCE_ST_BUSY);
        if (time_value < 4 * k + commit_lead)
          return refuse(HCE_ST_LATE);
        spec_pending = 1;
        spec_pending_time = time_value;
        return HCE_RESP_OKAY;
      end
      if (addr >= HCE_REG_STAGE_BASE && addr <= HCE_REG_STAGE_END) begin
        if (spec_running)
          return refuse(HCE_ST_PROG_ERR);
        word = (addr % 'h40) / 4;
        spec_staging[(addr - HCE_REG_STAGE_BASE) / 'h40][word] = data & record_word_mask(word);
        return HCE_RESP_OKAY;
      end
      if (addr >= HCE_REG_SCEN_BASE) begin
        record = (addr - HCE_REG_SCEN_BASE) / 'h40;
        if (spec_owned[record / HCE_SCEN_BANK_RECORDS])
          return refuse(HCE_ST_PROG_ERR);
        ram[record][(addr % 'h40) / 4] = data;
        return HCE_RESP_OKAY;
      end
      return HCE_RESP_OKAY;
    endfunction

    function void spec_read(hce_axi_item item);
      longint    k;
      bit [31:0] expected;
      k = item.accept_k;
      predicted_reads++;
      if (item.addr == HCE_REG_STATUS && spec_flags_known) begin
        scoreboard.check(((item.rdata ^ spec_flags) & DRAIN_STATUS_MASK) == 0,
                         $sformatf("STATUS read at clock %0d: 0x%03h, expected 0x%03h under 0x%03h",
                                   k, item.rdata, spec_flags & DRAIN_STATUS_MASK,
                                   DRAIN_STATUS_MASK));
      end else if (item.addr == HCE_REG_SEQ_STATE) begin
        expected = 0;
        expected[HCE_SEQ_PENDING] = spec_pending;
        expected[HCE_SEQ_RUNNING] = spec_running;
        expected[HCE_SEQ_BANK0_SEQ] = spec_owned[0];
        expected[HCE_SEQ_BANK0_SEQ + 1] = spec_owned[1];
        scoreboard.check((item.rdata & PLAY_SEQ_MASK) == expected,
                         $sformatf("SEQ_STATE read at clock %0d: 0x%02h, expected 0x%02h", k,
                                   item.rdata & PLAY_SEQ_MASK, expected));
      end else if (item.addr == HCE_REG_START_LO && spec_started) begin
        scoreboard.check(item.rdata == spec_start[31:0],
                         $sformatf("START_LO read at clock %0d: %0d, expected %0d", k, item.rdata,
                                   spec_start[31:0]));
      end else if (item.addr >= HCE_REG_STAGE_BASE && item.addr <= HCE_REG_STAGE_END
                   && spec_staging_known && !spec_running && k > spec_busy_until) begin
        expected = spec_staging[(item.addr - HCE_REG_STAGE_BASE) / 'h40][(item.addr % 'h40) / 4];
        scoreboard.check(item.rdata == expected,
                         $sformatf("staging read of 0x%04h at clock %0d: 0x%08h, expected 0x%08h",
                                   item.addr, k, item.rdata, expected));
      end else begin
        predicted_reads--;
      end
    endfunction

    // Every write and read of the chain in acceptance order, events first
    task predict_chain();
      hce_axi_item write_at_clock[longint];
      hce_axi_item read_at_clock[longint];
      int          slot_at_clock[longint];
      longint      first;
      longint      last;
      int          expected;
      first = slots[0].accept_k;
      last = first;
      foreach (slots[index]) begin
        if (slots[index].abandoned || !slots[index].accepted) begin
          scoreboard.check(0, $sformatf("chain write %0d (%s) completed", index, roles[index]));
          continue;
        end
        write_at_clock[slots[index].accept_k] = slots[index];
        slot_at_clock[slots[index].accept_k] = index;
        if (slots[index].accept_k > last)
          last = slots[index].accept_k;
      end
      foreach (reads[index]) begin
        if (reads[index].abandoned || !reads[index].accepted)
          continue;
        read_at_clock[reads[index].accept_k] = reads[index];
        if (reads[index].accept_k < first)
          first = reads[index].accept_k;
        if (reads[index].accept_k > last)
          last = reads[index].accept_k;
      end

      for (longint k = first; k <= last; k++) begin
        spec_events(k);
        if (write_at_clock.exists(k)) begin
          expected = spec_write(k, write_at_clock[k].addr, write_at_clock[k].data);
          predicted_writes++;
          scoreboard.check(int'(write_at_clock[k].resp) == expected,
                           $sformatf("%s write 0x%08h to 0x%04h at clock %0d of link %0d (%s): response %0d, expected %0d",
                                     roles[slot_at_clock[k]], write_at_clock[k].data,
                                     write_at_clock[k].addr, k, slot_link[slot_at_clock[k]],
                                     links[slot_link[slot_at_clock[k]]].describe(),
                                     write_at_clock[k].resp, expected));
        end
        if (read_at_clock.exists(k))
          spec_read(read_at_clock[k]);
      end
    endtask

    // Placement of each link as planned
    function void count_links();
      string role;
      foreach (slots[index]) begin
        role = roles[index];
        if (role == "start" || role == "start and stop") begin
          links[slot_link[index]].start_k = slots[index].accept_k;
          links[slot_link[index]].running = slots[index].resp == PATH_OKAY
                                            || role == "start and stop";
        end
        if (role == "stop" || role == "start and stop")
          links[slot_link[index]].stop_k = slots[index].accept_k;
        if (role == "after")
          links[slot_link[index]].after_k = slots[index].accept_k;
      end
      foreach (links[index]) begin
        if (!links[index].running
            || links[index].stop_k - links[index].start_k != links[index].stop_after
            || links[index].after_k - links[index].stop_k != PATH_STOP_BUSY + 1) begin
          $display("link %0d not placed: start %0d, stop %0d, write after the hold %0d", index,
                   links[index].start_k, links[index].stop_k, links[index].after_k);
          continue;
        end
        hits[$sformatf("%0d %0d", links[index].stop_after, links[index].after_hold)]++;
        placed[links[index].stop_after]++;
        if (links[index].first_group_size == 12)
          placed_full[links[index].stop_after]++;
      end
    endfunction

    // Scenario RAM words written by the chain read back as predicted
    task check_chain_ram();
      hce_axi_item item;
      int          record;
      foreach (slots[index]) begin
        if (slots[index].addr < HCE_REG_SCEN_BASE || slots[index].resp != PATH_OKAY)
          continue;
        record = (slots[index].addr - HCE_REG_SCEN_BASE) / 'h40;
        read(slots[index].addr, item);
        scoreboard.check(item.rdata == ram[record][(slots[index].addr % 'h40) / 4],
                         $sformatf("RAM word 0x%04h written at clock %0d reads 0x%08h", slots[index].addr,
                                   slots[index].accept_k, item.rdata));
      end
    endtask

    // ------------------------------------------------------------------------
    // Chain
    // ------------------------------------------------------------------------
    task run_chain(hce_drain_link chain[$]);
      bit armed;
      wait_applied();
      clocks(40);
      write_ok(HCE_REG_COMMIT_LO, 0);
      write_ok(HCE_REG_COMMIT_HI, 0);
      spec_commit_lo = 0;
      spec_commit_hi = 0;
      spec_running = 0;
      spec_pending = 0;
      spec_owned[0] = 0;
      spec_owned[1] = 0;
      spec_busy_until = -1000;
      spec_flags = 0;
      spec_flags_known = 0;
      spec_started = 0;
      spec_staging_known = 0;
      group_open.delete();
      links = chain;
      slots.delete();
      roles.delete();
      slot_link.delete();
      reads.delete();

      fast.burst_wanted = 1;
      push_k = now();
      $display("%s: chain of %0d links pushed at clock %0d (%0t)", name, links.size(), push_k, $time);
      add(HCE_REG_STATUS, 32'h0000_07FF, "clear", 0);
      foreach (links[index]) begin
        add_link(index, armed);
        armed = links[index].after_hold inside {DRAIN_ARM, DRAIN_HOLD_STOP};
      end
      add(HCE_REG_PLAY_CTRL, 1 << HCE_PLAY_STOP, "closing stop", links.size() - 1);
      add_reads(slots.size() + 8);
      foreach (slots[index])
        wait_item(slots[index]);
      foreach (reads[index])
        wait_item(reads[index]);
      fast.burst_wanted = 0;

      predict_chain();
      count_links();
      check_chain_ram();
      if (spec_pending) begin
        pending_time = spec_pending_time;
        wait_applied();
      end
      forget_staging();
      clear_flags('1);
    endtask

    function void report_placement();
      string text;
      text = "";
      for (int offset = 0; offset < DRAIN_STOP_OFFSETS; offset++)
        text = {text, $sformatf(" %0d:%0d/%0d", offset, placed.exists(offset) ? placed[offset] : 0,
                                placed_full.exists(offset) ? placed_full[offset] : 0)};
      $display("%s: links placed by stop offset (all/first group of 12):%s", name, text);
      $display("%s: %0d writes and %0d reads predicted", name, predicted_writes, predicted_reads);
    endfunction
  endclass

  // ==========================================================================
  // stop_drain: directed stops one to three clocks after a start
  // ==========================================================================
  // The first group holds 12 records. Every link is followed by each kind
  // of write in the first clock after the hold, and the chain also covers
  // a late first group and a one-record group ahead of a 12-record one.
  class hce_test_stop_drain extends hce_drain_test;
    function new(hce_env env);
      super.new("stop_drain", env);
    endfunction

    task directed_chain(int offsets[$], int kinds[$]);
      hce_drain_link chain[$];
      hce_drain_link link;
      foreach (offsets[index])
        foreach (kinds[kind]) begin
          link = new();
          link.set(offsets[index], kinds[kind], (index + kind) % 3 == 0);
          chain.push_back(link);
        end
      run_chain(chain);
    endtask

    task body();
      int all_kinds[$];
      int sweep[$];
      int offsets[$];
      int kinds[$];
      read_play_config();
      tones_both();
      for (int kind = 0; kind < DRAIN_KINDS; kind++)
        all_kinds.push_back(kind);
      for (int offset = 0; offset < DRAIN_STOP_OFFSETS; offset++)
        sweep.push_back(offset);

      // First group of 12 in time, 12 more after it
      load_scenario(12, s_min + $urandom_range(12), 12, 2 * s_min + 20 + $urandom_range(20), 12);
      offsets = '{1, 2, 3};
      directed_chain(offsets, all_kinds);
      kinds = '{DRAIN_ARM};
      directed_chain(sweep, kinds);

      // First group of 12 late, completing at the first limit
      load_scenario(12, s_min - 4 - $urandom_range(60), 12, 2 * s_min + $urandom_range(40), 1);
      offsets = '{1, 2, 3, 16, 17, 18, 19, 20};
      kinds = '{DRAIN_ARM, DRAIN_HOLD_STOP};
      directed_chain(offsets, kinds);

      // A one-record group, whose fetch ends at once, ahead of a 12-record one
      load_scenario(1, s_min + $urandom_range(20), 12, 2 * s_min + $urandom_range(40), 12);
      offsets = '{1, 2, 3, 4, 5, 6, 7, 8};
      kinds = '{DRAIN_ARM, DRAIN_STOP};
      directed_chain(offsets, kinds);

      report_placement();
      foreach (all_kinds[kind])
        for (int offset = 1; offset <= 3; offset++)
          scoreboard.check(hits.exists($sformatf("%0d %0d", offset, kind)),
                           $sformatf("stop %0d clocks after a start, then %s, placed", offset,
                                     drain_kind_name(kind)));
      foreach (sweep[offset])
        scoreboard.check(placed_full.exists(offset),
                         $sformatf("stop %0d clocks after the start of a 12-record group placed",
                                   offset));
      finish_path_checks();
    endtask
  endclass

  // ==========================================================================
  // stop_drain_random: random groups, stop offsets and writes after the hold
  // ==========================================================================
  class hce_test_stop_drain_random extends hce_drain_test;
    function new(hce_env env);
      super.new("stop_drain_random", env);
    endfunction

    task random_chain(int length, int offsets[$]);
      hce_drain_link chain[$];
      hce_drain_link link;
      for (int index = 0; index < length; index++) begin
        link = new();
        if (!link.randomize())
          $fatal(1, "link randomize failed");
        if (index < offsets.size())
          link.stop_after = offsets[index];
        chain.push_back(link);
      end
      run_chain(chain);
    endtask

    function int group_size();
      return ($urandom_range(2) == 0) ? 12 : $urandom_range(12, 1);
    endfunction

    task body();
      int sweep[$];
      int none[$];
      read_play_config();
      tones_both();
      for (int offset = 0; offset < DRAIN_STOP_OFFSETS; offset++)
        sweep.push_back(offset);
      sweep.shuffle();

      // Every offset with a first group of 12, then random groups
      load_scenario(12, s_min - 40 + $urandom_range(60), group_size(),
                    2 * s_min + $urandom_range(60), group_size());
      random_chain(DRAIN_STOP_OFFSETS, sweep);
      for (int round = 0; round < 6; round++) begin
        load_scenario(group_size(), s_min - 60 + $urandom_range(100), group_size(),
                      2 * s_min - 60 + $urandom_range(120), group_size());
        random_chain(16, none);
      end

      report_placement();
      foreach (sweep[index])
        scoreboard.check(placed_full.exists(sweep[index]),
                         $sformatf("stop %0d clocks after the start of a 12-record group placed",
                                   sweep[index]));
      finish_path_checks();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================
  function automatic hce_test_base hce_make_hostpath_test(string name, hce_env env);
    hce_test_arm_last_group arm_last_group;
    hce_test_cancel_race    cancel_race;
    hce_test_read_queue     read_queue;
    hce_test_bready_commit  bready_commit;
    hce_test_clear_window   clear_window;
    hce_test_host_stress    host_stress;
    hce_test_stop_late      stop_late;
    hce_test_stop_hold      stop_hold;
    hce_test_stop_drain     stop_drain;
    hce_test_stop_drain_random stop_drain_random;
    case (name)
      "arm_last_group": begin
        arm_last_group = new(env);
        return arm_last_group;
      end
      "cancel_race": begin
        cancel_race = new(env);
        return cancel_race;
      end
      "read_queue": begin
        read_queue = new(env);
        return read_queue;
      end
      "bready_commit": begin
        bready_commit = new(env);
        return bready_commit;
      end
      "clear_window": begin
        clear_window = new(env);
        return clear_window;
      end
      "host_stress": begin
        host_stress = new(env);
        return host_stress;
      end
      "stop_late": begin
        stop_late = new(env);
        return stop_late;
      end
      "stop_hold": begin
        stop_hold = new(env);
        return stop_hold;
      end
      "stop_drain": begin
        stop_drain = new(env);
        return stop_drain;
      end
      "stop_drain_random": begin
        stop_drain_random = new(env);
        return stop_drain_random;
      end
      default: return null;
    endcase
  endfunction

endpackage
