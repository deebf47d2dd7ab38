// ============================================================================
// hce_tests_play.sv  Scenario playback tests of the duplex top
// ============================================================================

`timescale 1ps/1ps

package hce_tests_play_pkg;

  import hce_tb_pkg::*;

  `include "hce_params.vh"
  `include "hce_record.vh"
  `include "hce_regmap.vh"

  localparam bit [1:0] PLAY_OKAY   = 2'b00;
  localparam bit [1:0] PLAY_SLVERR = 2'b10;

  localparam bit [31:0] PLAY_FLAGS_GROUP = (32'd1 << HCE_ST_LATE) | (32'd1 << HCE_ST_COMMIT);
  localparam bit [31:0] PLAY_SEQ_MASK    = 32'h0000_0037;
  localparam bit [31:0] PLAY_SEQ_ARMED   = 32'd1 << HCE_SEQ_ARMED;
  localparam bit [31:0] PLAY_SEQ_RUNNING = 32'd1 << HCE_SEQ_RUNNING;
  localparam bit [31:0] PLAY_SEQ_PENDING = 32'd1 << HCE_SEQ_PENDING;

  function automatic bit [31:0] play_seq_bank(int bank);
    return 32'd1 << (HCE_SEQ_BANK0_SEQ + bank);
  endfunction

  function automatic int play_free_bit(int bank);
    return HCE_ST_BANK0_FREE + bank;
  endfunction

  function automatic bit [14:0] play_ram_addr(int bank, int index, int word);
    return 15'(HCE_REG_SCEN_BASE + 'h40 * (HCE_SCEN_BANK_RECORDS * bank + index) + 4 * word);
  endfunction

  function automatic bit [14:0] play_arm_addr(int bank);
    return (bank == 0) ? HCE_REG_BANK0_ARM : HCE_REG_BANK1_ARM;
  endfunction

  // ==========================================================================
  // AXI master with back-to-back writes
  // ==========================================================================
  // In burst mode the next write is presented in the clock after the last
  // one was accepted and BREADY and RREADY stay high, so the host can write
  // on every clock.
  class hce_burst_master extends hce_axi_master;
    bit burst_wanted;

    function new(virtual hce_duplex_if vif, hce_scoreboard scoreboard);
      super.new(vif, scoreboard);
    endfunction

    virtual function void drive(longint k, bit ready);
      burst = burst_wanted;
      super.drive(k, ready);
    endfunction
  endclass

  // ==========================================================================
  // Scenario
  // ==========================================================================
  class hce_play_group;
    hce_tap_record records[$];
    longint        offset;
    bit            last_scenario;
    longint        time_value;
    bit            late;
    longint        complete;

    function int size();
      return records.size();
    endfunction
  endclass

  // Groups in playing order, cut into chunks of one bank each. Chunk c is
  // played from bank c mod 2.
  class hce_scenario;
    hce_play_group groups[$];
    int            chunk_groups[$];
    longint        start;

    function int chunks();
      return chunk_groups.size();
    endfunction

    function int first_group(int chunk);
      int index;
      for (int c = 0; c < chunk; c++)
        index += chunk_groups[c];
      return index;
    endfunction

    function int last_group(int chunk);
      return first_group(chunk) + chunk_groups[chunk] - 1;
    endfunction

    function int records(int chunk);
      int count;
      for (int index = first_group(chunk); index <= last_group(chunk); index++)
        count += groups[index].size();
      return count;
    endfunction

    function int chunk_of(int group);
      int first;
      for (int c = 0; c < chunk_groups.size(); c++) begin
        if (group < first + chunk_groups[c])
          return c;
        first += chunk_groups[c];
      end
      return -1;
    endfunction

    // Lateness limit of the specification
    function void predict(longint start_sample, int s_min);
      longint limit;
      start = start_sample;
      limit = start_sample + s_min;
      foreach (groups[index]) begin
        groups[index].time_value = start_sample + groups[index].offset;
        if (groups[index].time_value < limit) begin
          groups[index].late = 1;
          groups[index].complete = limit;
          limit += s_min;
        end else begin
          groups[index].late = 0;
          groups[index].complete = groups[index].time_value;
          limit = groups[index].time_value + s_min;
        end
      end
    endfunction

    function longint chunk_end(int chunk);
      return groups[last_group(chunk)].complete;
    endfunction
  endclass

  // ==========================================================================
  // Shared steps
  // ==========================================================================
  virtual class hce_play_test extends hce_test_base;
    hce_burst_master fast;
    bit [31:0]       ram[256][16];
    bit              ram_written[256];
    int unsigned     lag;
    bit              monitor_stop;
    bit              monitor_done;
    int              monitor_limit;
    int unsigned     monitor_checks;
    int unsigned     monitor_skips;
    int              s_min;

    function new(string name, hce_env env);
      super.new(name, env);
      env.playback_built = 1;
      fast = new(env.vif, env.scoreboard);
      env.axi = fast;
      s_min = HCE_S_MIN;
      monitor_done = 1;
    endfunction

    virtual function longint clock_limit();
      return 120000;
    endfunction

    // The model answers every DAC word of a playback test
    task finish_checks();
      scoreboard.check(scoreboard.dac_unanswered == 0,
                       $sformatf("%0d DAC words without a model answer", scoreboard.dac_unanswered));
      $display("group monitor: %0d groups checked, %0d skipped", monitor_checks, monitor_skips);
    endtask

    task read_play_config();
      bit [31:0] value;
      read_config();
      read_data(HCE_REG_S_MIN, value);
      scoreboard.check(value == HCE_S_MIN, $sformatf("S_MIN reads %0d", value));
      s_min = HCE_S_MIN;
    endtask

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------

    task clear_flags(bit [31:0] bits);
      write_ok(HCE_REG_STATUS, bits);
    endtask

    // A read given a clock bound goes ahead of the queue and must be
    // accepted before that clock
    task timed_read(bit [14:0] addr, longint by_clock, string what, output hce_axi_item item);
      if (by_clock < 0) begin
        read(addr, item);
        return;
      end
      item = fast.read_urgent(addr);
      wait_item(item);
      scoreboard.check(item.abandoned || item.accept_k < by_clock,
                       $sformatf("%s: read of 0x%04h at clock %0d, before clock %0d", what, addr,
                                 item.accept_k, by_clock));
    endtask

    task expect_flags(bit [31:0] mask, bit [31:0] expected, string what, longint by_clock = -1);
      hce_axi_item item;
      timed_read(HCE_REG_STATUS, by_clock, what, item);
      scoreboard.check(((item.rdata ^ expected) & mask) == 0,
                       $sformatf("%s: STATUS 0x%03h at clock %0d, expected 0x%03h under 0x%03h",
                                 what, item.rdata, item.accept_k, expected & mask, mask));
    endtask

    task expect_flag(int bit_index, bit expected, string what, longint by_clock = -1);
      expect_flags(32'd1 << bit_index, {31'd0, expected} << bit_index, what, by_clock);
    endtask

    task expect_seq(bit [31:0] expected, string what, longint by_clock = -1);
      hce_axi_item item;
      timed_read(HCE_REG_SEQ_STATE, by_clock, what, item);
      scoreboard.check((item.rdata & PLAY_SEQ_MASK) == expected,
                       $sformatf("%s: SEQ_STATE 0x%02h at clock %0d, expected 0x%02h", what,
                                 item.rdata, item.accept_k, expected));
    endtask

    task expect_refused(bit [14:0] addr, bit [31:0] data, int flag, string what);
      hce_axi_item item;
      clear_flags(32'd1 << flag);
      write(addr, data, item);
      scoreboard.check(item.resp == PLAY_SLVERR,
                       $sformatf("%s: write 0x%08h to 0x%04h at clock %0d refused", what, data,
                                 addr, item.accept_k));
      expect_flag(flag, 1, what);
    endtask

    task expect_accepted(bit [14:0] addr, bit [31:0] data, string what, output hce_axi_item item);
      write(addr, data, item);
      scoreboard.check(item.resp == PLAY_OKAY,
                       $sformatf("%s: write 0x%08h to 0x%04h at clock %0d accepted", what, data,
                                 addr, item.accept_k));
    endtask

    task expect_start_time(longint expected, string what);
      bit [31:0] low;
      bit [31:0] high;
      read_data(HCE_REG_START_LO, low);
      read_data(HCE_REG_START_HI, high);
      scoreboard.check({high, low} == expected,
                       $sformatf("%s: START %0d, expected %0d", what, {high, low}, expected));
    endtask

    // Write accepted at target_k when the block takes it without a wait.
    // The extra clocks the block took last time are kept in lag.
    task write_at(longint target_k, bit [14:0] addr, bit [31:0] data, output hce_axi_item item);
      longint push_k;
      until_clock(target_k - 2 - lag);
      push_k = now();
      item = fast.push_urgent(addr, data);
      wait_item(item);
      if (!item.abandoned && item.accept_k >= push_k + 2 && item.accept_k - push_k - 2 < 4)
        lag = item.accept_k - push_k - 2;
    endtask

    // ------------------------------------------------------------------------
    // Records
    // ------------------------------------------------------------------------
    // Random record with a small gain step, so that a ramp stays in range
    function hce_tap_record play_record(int tap, int gain_limit = 2500);
      hce_tap_record record;
      record = new();
      record.gain_limit = gain_limit;
      if (!record.randomize())
        $fatal(1, "record randomize failed");
      record.step_i = $signed(32'($urandom_range(65535))) - 32768;
      record.step_q = $signed(32'($urandom_range(65535))) - 32768;
      record.control_tap = 4'(tap);
      return record;
    endfunction

    function hce_tap_record play_fixed(int tap, int delay_max = 400);
      hce_tap_record record;
      record = fixed_tap(mu_delay($urandom_range(delay_max), $urandom_range(16'hFFFF)),
                         random_gain(1500, 4000), random_gain(0, 1500), $urandom);
      record.control_tap = 4'(tap);
      return record;
    endfunction

    function hce_play_group make_group(int size, longint offset, bit fixed = 0,
                                       bit repeat_tap = 0);
      hce_play_group group;
      int            taps[$];
      int            tap;
      group = new();
      group.offset = offset;
      for (int index = 0; index < size; index++) begin
        if (index < 12) begin
          do
            tap = $urandom_range(11);
          while (tap inside {taps});
          if (repeat_tap && index > 0 && $urandom_range(3) == 0)
            tap = taps[$urandom_range(taps.size() - 1)];
        end else begin
          tap = $urandom_range(11);
        end
        taps.push_back(tap);
        group.records.push_back(fixed ? play_fixed(tap) : play_record(tap));
      end
      return group;
    endfunction

    // Group flags and time go on the last record. The time words of the
    // other records are random and must be ignored.
    function void seal(hce_play_group group);
      hce_tap_record record;
      foreach (group.records[index]) begin
        record = group.records[index];
        if (index == group.size() - 1) begin
          record.control_flags = {group.last_scenario, 1'b1};
          record.time_lo = group.offset[31:0];
          record.time_hi = group.offset[63:32];
        end else begin
          record.control_flags = 2'b00;
          record.time_lo = $urandom;
          record.time_hi = $urandom;
        end
      end
    endfunction

    // Pushes the 16 writes of a record without waiting
    function void put_record(int bank, int index, hce_tap_record record, ref hce_axi_item items[$]);
      for (int word = 0; word < 16; word++)
        items.push_back(env.axi.push_write(play_ram_addr(bank, index, word), record.word(word)));
    endfunction

    task settle_writes(hce_axi_item items[$], string what);
      int refused;
      int bank_record;
      foreach (items[index]) begin
        wait_item(items[index]);
        if (items[index].abandoned)
          continue;
        if (items[index].resp != PLAY_OKAY) begin
          refused++;
        end else if (items[index].addr >= HCE_REG_SCEN_BASE) begin
          bank_record = (items[index].addr - HCE_REG_SCEN_BASE) / 'h40;
          ram[bank_record][(items[index].addr % 'h40) / 4] = items[index].data;
          ram_written[bank_record] = 1;
        end
      end
      scoreboard.check(refused == 0, $sformatf("%s: %0d of %0d writes refused", what, refused,
                                               items.size()));
    endtask

    // Writes of one chunk from record 0 of a bank, without waiting
    function void put_chunk(hce_scenario scenario, int chunk, int bank, ref hce_axi_item items[$]);
      int index;
      for (int group = scenario.first_group(chunk); group <= scenario.last_group(chunk); group++) begin
        seal(scenario.groups[group]);
        foreach (scenario.groups[group].records[record])
          put_record(bank, index++, scenario.groups[group].records[record], items);
      end
    endfunction

    task load_chunk(hce_scenario scenario, int chunk, int bank, bit burst = 1);
      hce_axi_item items[$];
      fast.burst_wanted = burst;
      put_chunk(scenario, chunk, bank, items);
      settle_writes(items, $sformatf("chunk %0d into bank %0d", chunk, bank));
      fast.burst_wanted = 0;
    endtask

    task arm(int bank, int count, output hce_axi_item item);
      write(play_arm_addr(bank), count, item);
    endtask

    task arm_ok(int bank, int count);
      hce_axi_item item;
      arm(bank, count, item);
      scoreboard.check(item.resp == PLAY_OKAY,
                       $sformatf("bank %0d armed with %0d records at clock %0d", bank, count,
                                 item.accept_k));
    endtask

    // Start by PLAY_CTRL, returns S0
    task start(output longint start_sample, input bit [31:0] control = 1);
      hce_axi_item item;
      write(HCE_REG_PLAY_CTRL, control, item);
      scoreboard.check(item.resp == PLAY_OKAY,
                       $sformatf("playback start at clock %0d accepted", item.accept_k));
      start_sample = 4 * item.accept_k;
      forget_staging();
    endtask

    function void forget_staging();
      for (int tap = 0; tap < 12; tap++) begin
        staged_record[tap] = null;
        for (int word = 0; word < 16; word++)
          staged[tap][word] = '0;
      end
    endfunction

    function void forget_ram();
      for (int index = 0; index < 256; index++)
        ram_written[index] = 0;
    endfunction

    // ------------------------------------------------------------------------
    // Trajectories of applied groups
    // ------------------------------------------------------------------------
    // A later record of the same tap replaces an earlier one
    function void apply_group(hce_play_group group);
      hce_tap_record last[int];
      foreach (group.records[index])
        last[int'(group.records[index].control_tap)] = group.records[index];
      foreach (last[tap]) begin
        track[tap] = track[tap].copy();
        track[tap].apply(group.time_value, last[tap]);
        history[tap].push_back(track[tap]);
      end
    endfunction

    function void apply_in_time(hce_scenario scenario);
      foreach (scenario.groups[index]) begin
        if (!scenario.groups[index].late)
          apply_group(scenario.groups[index]);
        if (scenario.groups[index].last_scenario)
          break;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Group monitor
    // ------------------------------------------------------------------------
    // LATE and COMMIT of every stride-th played group. A group is checked
    // when the neighbouring groups leave room for a clear before its
    // earliest clock and a read after its latest clock. The next clear is
    // pushed only once the read is accepted, because a write accepted in the
    // same clock as a read is performed first.
    task monitor(hce_play_group played[$], int stride = 1);
      hce_axi_item clear_item;
      hce_axi_item read_item;
      hce_axi_item clears[$];
      hce_axi_item reads[$];
      int          indices[$];
      longint      event_k;
      longint      clear_low;
      longint      clear_high;
      longint      read_low;
      longint      read_high;

      monitor_done = 0;
      for (int index = 0; index < played.size() && !monitor_stop; index += stride) begin
        while (index > monitor_limit && !monitor_stop)
          @(env.stepped);
        if (monitor_stop)
          break;
        event_k = played[index].complete / 4;
        clear_low = (index > 0) ? played[index - 1].complete / 4 + 7 : now() + 2;
        if (clear_low < now() + 2)
          clear_low = now() + 2;
        clear_high = event_k - 1;
        read_low = event_k + 6;
        read_high = (index + 1 < played.size()) ? played[index + 1].complete / 4 - 1
                                                : read_low + 1000;
        if (clear_high - clear_low < 2 || read_high - read_low < 3) begin
          monitor_skips++;
          continue;
        end
        until_clock(clear_low - 2);
        if (monitor_stop)
          break;
        clear_item = fast.push_urgent(HCE_REG_STATUS, PLAY_FLAGS_GROUP);
        until_clock(read_low - 2);
        if (monitor_stop)
          break;
        read_item = fast.read_urgent(HCE_REG_STATUS);
        while (!read_item.accepted && !read_item.done)
          @(env.stepped);
        clears.push_back(clear_item);
        reads.push_back(read_item);
        indices.push_back(index);
      end

      foreach (indices[entry]) begin
        wait_item(clears[entry]);
        wait_item(reads[entry]);
        monitor_check(played[indices[entry]], clears[entry], reads[entry],
                      (indices[entry] > 0) ? played[indices[entry] - 1].complete / 4 + 7 : 0,
                      (indices[entry] + 1 < played.size())
                      ? played[indices[entry] + 1].complete / 4 - 1 : 1 << 40);
      end
      monitor_done = 1;
    endtask

    function void monitor_check(hce_play_group group, hce_axi_item clear_item,
                                hce_axi_item read_item, longint clear_low, longint read_high);
      bit [31:0] expected;
      if (clear_item.abandoned || read_item.abandoned || clear_item.accept_k < clear_low
          || clear_item.accept_k >= group.complete / 4 || read_item.accept_k < group.complete / 4 + 6
          || read_item.accept_k > read_high) begin
        monitor_skips++;
        return;
      end
      expected = group.late ? (32'd1 << HCE_ST_LATE) : (32'd1 << HCE_ST_COMMIT);
      monitor_checks++;
      scoreboard.check((read_item.rdata & PLAY_FLAGS_GROUP) == expected,
                       $sformatf("group at %0d (%s, completes at %0d): STATUS 0x%03h at clock %0d",
                                 group.time_value, group.late ? "late" : "applied",
                                 group.complete, read_item.rdata, read_item.accept_k));
    endfunction

    task start_monitor(hce_play_group played[$], int stride = 1, int limit = 1 << 30);
      monitor_stop = 0;
      monitor_done = 0;
      monitor_limit = limit;
      fork
        monitor(played, stride);
      join_none
    endtask

    task stop_monitor();
      monitor_stop = 1;
      while (!monitor_done)
        @(env.stepped);
    endtask

    // Groups played up to the end of the scenario or of a chunk
    function void played_groups(hce_scenario scenario, int last_chunk, ref hce_play_group played[$]);
      played.delete();
      for (int index = 0; index <= scenario.last_group(last_chunk); index++) begin
        played.push_back(scenario.groups[index]);
        if (scenario.groups[index].last_scenario)
          break;
      end
    endfunction

    // Reads of a played-out or owned bank give the written records, each
    // within the bound of the specification
    task check_ram(int bank, int first, int count, string what);
      hce_axi_item item;
      int          bad;
      int          slow;
      int          index;
      fast.burst_wanted = 1;
      for (int record = first; record < first + count; record++) begin
        index = HCE_SCEN_BANK_RECORDS * bank + record;
        if (!ram_written[index])
          continue;
        for (int word = 0; word < 16; word += 1 + $urandom_range(3)) begin
          read(play_ram_addr(bank, record, word), item);
          if (item.abandoned)
            continue;
          if (item.rdata != ram[index][word] || item.resp != PLAY_OKAY)
            bad++;
          if (item.response_k - item.accept_k > HCE_RAM_READ_BOUND)
            slow++;
        end
      end
      fast.burst_wanted = 0;
      scoreboard.check(bad == 0, $sformatf("%s: %0d scenario RAM words read back wrong", what, bad));
      scoreboard.check(slow == 0, $sformatf("%s: %0d scenario RAM reads beyond %0d clocks", what,
                                            slow, HCE_RAM_READ_BOUND));
    endtask

    // Until an event at this sample is surely flagged
    task after_sample(longint sample);
      until_clock(sample / 4 + 7);
    endtask
  endclass

  // ==========================================================================
  // play_swaps: bank swaps at the sustained rate
  // ==========================================================================
  // The last groups of consecutive banks complete period clocks apart, the
  // stated P = 2,048 + 1 + D + COMMIT_LEAD / 4 + h, or shortfall clocks
  // less. The host waits h clocks after the rising edge of irq, writes one
  // word on every clock with BREADY high, arms the bank and then clears its
  // BANKb_FREE flag. At P every swap goes on, one clock faster the first
  // refill is armed one clock late and playback underruns.
  localparam int PLAY_PIPELINE_DEPTH = 3;
  localparam int PLAY_HOST_REACTION  = 100;
  localparam int PLAY_BANK_WRITES    = 16 * HCE_SCEN_BANK_RECORDS;

  class hce_test_play_swaps extends hce_play_test;
    int     banks;
    int     shortfall;
    int     period;
    bit     underrun_seen;
    longint refill_clocks[$];
    real    write_rates[$];

    function new(hce_env env, string name = "play_swaps", int shortfall = 0);
      super.new(name, env);
      this.shortfall = shortfall;
    endfunction

    virtual function longint clock_limit();
      return 60000;
    endfunction

    // Groups of 2 to 4 records spread evenly over each bank's period, the
    // last one on the bank end, each bank end in a random lane
    function hce_scenario build();
      hce_scenario   scenario;
      hce_play_group group;
      int            sizes[$];
      int            left;
      longint        bank_start;
      longint        bank_end;
      scenario = new();
      bank_start = 0;
      for (int chunk = 0; chunk < banks; chunk++) begin
        bank_end = 4 * (longint'(period + shortfall) + longint'(chunk) * period)
                   + $urandom_range(3);
        sizes.delete();
        left = HCE_SCEN_BANK_RECORDS;
        while (left > 0) begin
          sizes.push_back((left <= 4) ? left : (left == 5) ? 3 : $urandom_range(4, 2));
          left -= sizes[$];
        end
        scenario.chunk_groups.push_back(sizes.size());
        foreach (sizes[index]) begin
          group = make_group(sizes[index], bank_start + (bank_end - bank_start) * (index + 1)
                                                       / sizes.size());
          scenario.groups.push_back(group);
        end
        bank_start = bank_end;
      end
      scenario.groups[$].last_scenario = 1;
      return scenario;
    endfunction

    // Rising edge of irq as launched, one clock before the monitor sees it
    task wait_irq_rise(longint give_up_k, output longint rise_k);
      logic previous;
      rise_k = -1;
      previous = env.vif.cb.irq;
      while (now() < give_up_k) begin
        @(env.stepped);
        if (env.vif.cb.irq === 1'b1 && previous === 1'b0) begin
          rise_k = now() - 1;
          return;
        end
        previous = env.vif.cb.irq;
      end
    endtask

    // Refill of one bank after the host has seen its BANKb_FREE
    task refill(hce_scenario scenario, int chunk, output hce_axi_item arm_item);
      hce_axi_item items[$];
      hce_axi_item clear_item;
      longint      freed;
      longint      rise_k;
      longint      deadline;
      int          bank;
      bank = chunk % 2;
      freed = scenario.chunk_end(chunk - 2) / 4;
      wait_irq_rise(freed + 40, rise_k);
      scoreboard.check(rise_k == freed + 4,
                       $sformatf("chunk %0d: irq rises at clock %0d for bank %0d freed at clock %0d",
                                 chunk, rise_k, bank, freed));
      if (rise_k < 0)
        rise_k = freed + 4;
      until_clock(rise_k + PLAY_HOST_REACTION - 2);
      fast.burst_wanted = 1;
      put_chunk(scenario, chunk, bank, items);
      arm_item = env.axi.push_write(play_arm_addr(bank), scenario.records(chunk));
      items.push_back(arm_item);
      clear_item = env.axi.push_write(HCE_REG_STATUS, 32'd1 << play_free_bit(bank));
      settle_writes(items, $sformatf("refill of chunk %0d", chunk));
      wait_item(clear_item);
      fast.burst_wanted = 0;

      deadline = scenario.chunk_end(chunk - 1);
      refill_clocks.push_back(arm_item.accept_k - items[0].accept_k + 1);
      write_rates.push_back(real'(items.size()) / real'(refill_clocks[$]));
      $display("chunk %0d: first write at clock %0d, %0d clocks after irq, %0d writes in %0d clocks, armed at clock %0d, %0d samples before the deadline",
               chunk, items[0].accept_k, items[0].accept_k - rise_k, items.size(),
               refill_clocks[$], arm_item.accept_k, deadline - 4 * arm_item.accept_k - commit_lead);
      scoreboard.check(items[0].accept_k == rise_k + PLAY_HOST_REACTION,
                       $sformatf("chunk %0d: host reaction of %0d clocks", chunk,
                                 items[0].accept_k - rise_k));
      scoreboard.check(refill_clocks[$] == items.size(),
                       $sformatf("chunk %0d: %0d writes accepted on consecutive clocks (%0d clocks)",
                                 chunk, items.size(), refill_clocks[$]));
    endtask

    task body();
      hce_scenario scenario;
      hce_axi_item arm_item;
      longint      start_sample;
      longint      deadline;
      bit          in_time;

      banks = 6;
      period = PLAY_BANK_WRITES + 1 + PLAY_PIPELINE_DEPTH + HCE_COMMIT_LEAD / 4
               + PLAY_HOST_REACTION - shortfall;
      read_play_config();
      tones_both();
      write_ok(HCE_REG_IRQ_EN, (32'd1 << HCE_ST_BANK0_FREE) | (32'd1 << HCE_ST_BANK1_FREE));
      scenario = build();
      $display("%s: %0d banks of %0d records, %0d groups, bank ends %0d clocks apart", name, banks,
               HCE_SCEN_BANK_RECORDS, scenario.groups.size(), period);

      // Both banks filled, armed and started
      load_chunk(scenario, 0, 0);
      load_chunk(scenario, 1, 1);
      arm_ok(0, scenario.records(0));
      arm_ok(1, scenario.records(1));
      clear_flags('1);
      start(start_sample);
      scenario.predict(start_sample, s_min);
      foreach (scenario.groups[index])
        scoreboard.check(!scenario.groups[index].late,
                         $sformatf("group %0d at %0d not late", index,
                                   scenario.groups[index].time_value));

      // Refill each bank while the other plays
      for (int chunk = 2; chunk < scenario.chunks(); chunk++) begin
        refill(scenario, chunk, arm_item);
        deadline = scenario.chunk_end(chunk - 1);
        in_time = 4 * arm_item.accept_k + commit_lead <= deadline;
        if (shortfall == 0) begin
          scoreboard.check(in_time && arm_item.resp == PLAY_OKAY,
                           $sformatf("chunk %0d armed at clock %0d, in time for sample %0d", chunk,
                                     arm_item.accept_k, deadline));
        end else begin
          scoreboard.check(!in_time, $sformatf("chunk %0d armed at clock %0d, after the deadline",
                                               chunk, arm_item.accept_k));
          after_sample(deadline);
          expect_flags((32'd1 << HCE_ST_UNDERRUN) | (32'd1 << HCE_ST_PLAY_END),
                       32'd1 << HCE_ST_UNDERRUN, "underrun at the first late arm");
          expect_seq(0, "playback ended, both banks back with the host");
          underrun_seen = 1;
          break;
        end
      end

      if (shortfall == 0) begin
        after_sample(scenario.groups[$].complete);
        expect_flags((32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_UNDERRUN) | (32'd1 << HCE_ST_BUSY)
                     | (32'd1 << HCE_ST_PROG_ERR) | (32'd1 << HCE_ST_LATE),
                     32'd1 << HCE_ST_PLAY_END, "scenario played out");
        expect_seq(0, "after the last group");
        scoreboard.check(refill_clocks.size() == banks - 2,
                         $sformatf("%0d refills during playback", refill_clocks.size()));
      end else begin
        scoreboard.check(underrun_seen, "underrun one clock faster than the stated rate");
      end
      foreach (refill_clocks[index])
        $display("measured: refill of %0d records with its arm in %0d clocks, sustained write rate %0.3f writes per clock",
                 HCE_SCEN_BANK_RECORDS, refill_clocks[index], write_rates[index]);
      clocks(300);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // play_underrun: playback faster than the refill
  // ==========================================================================
  class hce_test_play_underrun extends hce_play_test;
    function new(hce_env env);
      super.new("play_underrun", env);
    endfunction

    virtual function longint clock_limit();
      return 60000;
    endfunction

    function hce_scenario build(int chunk_records[$], int size, int spacing, int first_offset,
                                bit last_scenario);
      hce_scenario scenario;
      longint      offset;
      int          left;
      int          take;
      scenario = new();
      offset = first_offset;
      foreach (chunk_records[chunk]) begin
        left = chunk_records[chunk];
        scenario.chunk_groups.push_back(0);
        while (left > 0) begin
          take = (left < size) ? left : size;
          scenario.groups.push_back(make_group(take, offset));
          scenario.chunk_groups[chunk]++;
          left -= take;
          offset += spacing + $urandom_range(3);
        end
      end
      scenario.groups[$].last_scenario = last_scenario;
      return scenario;
    endfunction

    // Bank 0 plays out while bank 1 is still being written
    task slow_refill();
      hce_scenario   scenario;
      hce_play_group played[$];
      hce_axi_item   items[$];
      hce_axi_item   arm_item;
      longint        start_sample;
      longint        ended;

      scenario = build('{48 + 4 * $urandom_range(4), 64}, 4, s_min + $urandom_range(40), s_min, 1);
      load_chunk(scenario, 0, 0);
      arm_ok(0, scenario.records(0));
      clear_flags('1);
      start(start_sample);
      scenario.predict(start_sample, s_min);
      played_groups(scenario, 0, played);
      start_monitor(played);
      ended = scenario.chunk_end(0);
      $display("slow refill: bank 0 ends at sample %0d (clock %0d)", ended, ended / 4);

      fast.burst_wanted = 1;
      put_chunk(scenario, 1, 1, items);
      arm_item = env.axi.push_write(HCE_REG_BANK1_ARM, scenario.records(1));
      items.push_back(arm_item);
      until_clock(ended / 4 - 16);
      expect_flags(32'd1 << HCE_ST_UNDERRUN, 0, "before the end of bank 0", ended / 4);
      expect_seq(PLAY_SEQ_RUNNING | play_seq_bank(0), "bank 0 still playing", ended / 4);
      after_sample(ended);
      expect_flags((32'd1 << HCE_ST_UNDERRUN) | (32'd1 << HCE_ST_BANK0_FREE)
                   | (32'd1 << HCE_ST_BANK1_FREE) | (32'd1 << HCE_ST_PLAY_END),
                   (32'd1 << HCE_ST_UNDERRUN) | (32'd1 << HCE_ST_BANK0_FREE), "underrun");
      expect_seq(0, "playback ended by the underrun");
      stop_monitor();
      settle_writes(items, "bank 1 written after the underrun");
      fast.burst_wanted = 0;
      scoreboard.check(4 * arm_item.accept_k + commit_lead > ended,
                       "bank 1 armed too late for bank 0");
      expect_seq(play_seq_bank(1), "bank 1 armed after the end");

      // The taps keep running
      clocks(400);

      // A new start plays bank 0 again and goes on with bank 1, armed
      // long before
      clear_flags('1);
      arm_ok(0, scenario.records(0));
      start(start_sample);
      scenario.predict(start_sample, s_min);
      played_groups(scenario, 1, played);
      start_monitor(played, 2);
      ended = played[$].complete;
      after_sample(scenario.chunk_end(0));
      expect_flags((32'd1 << HCE_ST_UNDERRUN) | (32'd1 << HCE_ST_BANK0_FREE),
                   32'd1 << HCE_ST_BANK0_FREE, "bank 0 again, bank 1 armed");
      expect_seq(PLAY_SEQ_RUNNING | play_seq_bank(1), "bank 1 playing");
      after_sample(ended);
      expect_flags((32'd1 << HCE_ST_UNDERRUN) | (32'd1 << HCE_ST_BANK1_FREE)
                   | (32'd1 << HCE_ST_PLAY_END), (32'd1 << HCE_ST_BANK1_FREE)
                   | (32'd1 << HCE_ST_PLAY_END), "played out through bank 1");
      expect_seq(0, "after the scenario");
      stop_monitor();
    endtask

    // Bank 1 armed exactly at the last clock that counts, then one later.
    // The last group of bank 0 may be late, so that bank 0 ends at the
    // limit, and the first group of bank 1 holds 12 records S_MIN after
    // that end, which leaves the sequencer 48 clocks from the arm.
    task arm_boundary(bit late_arm, ref int hits[int]);
      hce_scenario   scenario;
      hce_play_group played[$];
      hce_axi_item   arm_item;
      longint        start_sample;
      longint        ended;
      longint        target_k;
      longint        offset;
      bit            goes_on;
      bit            late_end;
      int            groups;

      scenario = new();
      groups = 2 + $urandom_range(4);
      late_end = $urandom_range(1);
      offset = 200 + $urandom_range(3);
      for (int index = 0; index < groups; index++) begin
        if (index == groups - 1 && late_end)
          offset -= 100 + 1 + $urandom_range(60);
        scenario.groups.push_back(make_group(1, offset));
        offset += s_min + 100;
      end
      offset = late_end ? scenario.groups[groups - 2].offset + 2 * s_min
                        : scenario.groups[groups - 1].offset + s_min;
      scenario.groups.push_back(make_group(12, offset));
      scenario.groups.push_back(make_group($urandom_range(12, 1), offset + s_min));
      scenario.groups[$].last_scenario = 1;
      scenario.chunk_groups = '{groups, 2};
      load_chunk(scenario, 0, 0);
      load_chunk(scenario, 1, 1);
      arm_ok(0, scenario.records(0));
      clear_flags('1);
      start(start_sample);
      scenario.predict(start_sample, s_min);
      ended = scenario.chunk_end(0);
      scoreboard.check(scenario.groups[groups - 1].late == late_end
                       && !scenario.groups[groups].late
                       && scenario.groups[groups].time_value == ended + s_min,
                       "bank 1 starts S_MIN after the end of bank 0");
      target_k = (ended - commit_lead) / 4 + late_arm;
      write_at(target_k, HCE_REG_BANK1_ARM, scenario.records(1), arm_item);
      goes_on = 4 * arm_item.accept_k + commit_lead <= ended;
      if (arm_item.accept_k == target_k)
        hits[late_arm] = 1;
      $display("arm of bank 1 at clock %0d, %0d samples before bank 0 ends at %0d%s: %s",
               arm_item.accept_k, ended - 4 * arm_item.accept_k, ended,
               late_end ? " (late)" : "", goes_on ? "goes on" : "underrun");
      scoreboard.check(arm_item.resp == PLAY_OKAY, "arm of bank 1 during playback accepted");
      played_groups(scenario, goes_on ? 1 : 0, played);
      start_monitor(played);
      after_sample(played[$].complete);
      if (goes_on)
        expect_flags((32'd1 << HCE_ST_UNDERRUN) | (32'd1 << HCE_ST_PLAY_END)
                     | (32'd1 << HCE_ST_BANK0_FREE) | (32'd1 << HCE_ST_BANK1_FREE),
                     (32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_BANK0_FREE)
                     | (32'd1 << HCE_ST_BANK1_FREE), "bank 1 armed in time");
      else
        expect_flags((32'd1 << HCE_ST_UNDERRUN) | (32'd1 << HCE_ST_PLAY_END)
                     | (32'd1 << HCE_ST_BANK0_FREE) | (32'd1 << HCE_ST_BANK1_FREE),
                     (32'd1 << HCE_ST_UNDERRUN) | (32'd1 << HCE_ST_BANK0_FREE)
                     | (32'd1 << HCE_ST_BANK1_FREE), "bank 1 armed one clock late");
      expect_seq(0, "both banks back");
      stop_monitor();
      clocks(100);
    endtask

    task body();
      int hits[int];
      read_play_config();
      tones_both();
      write_ok(HCE_REG_IRQ_EN, (32'd1 << HCE_ST_UNDERRUN) | (32'd1 << HCE_ST_BANK1_FREE));
      slow_refill();
      for (int attempt = 0; attempt < 6 && hits.size() < 2; attempt++) begin
        arm_boundary(0, hits);
        arm_boundary(1, hits);
      end
      scoreboard.check(hits.exists(0) && hits.exists(1), "arm on both sides of the deadline");
      clocks(200);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // play_late: group spacing and the lateness limit
  // ==========================================================================
  class hce_test_play_late extends hce_play_test;
    function new(hce_env env);
      super.new("play_late", env);
    endfunction

    function hce_scenario from_offsets(longint offsets[$], bit last_scenario);
      hce_scenario scenario;
      scenario = new();
      foreach (offsets[index])
        scenario.groups.push_back(make_group($urandom_range(3, 1), offsets[index], 1));
      scenario.chunk_groups.push_back(offsets.size());
      scenario.groups[$].last_scenario = last_scenario;
      return scenario;
    endfunction

    // Plays one bank and checks the planned lateness against the pattern
    task play_bank(hce_scenario scenario, bit expected_late[$], string what);
      hce_play_group played[$];
      longint        start_sample;
      load_chunk(scenario, 0, 0);
      clear_flags('1);
      arm_ok(0, scenario.records(0));
      start(start_sample);
      scenario.predict(start_sample, s_min);
      foreach (scenario.groups[index]) begin
        scoreboard.check(scenario.groups[index].late == expected_late[index],
                         $sformatf("%s: group %0d at offset %0d planned %s", what, index,
                                   scenario.groups[index].offset,
                                   expected_late[index] ? "late" : "in time"));
        if (!scenario.groups[index].late)
          apply_group(scenario.groups[index]);
      end
      played_groups(scenario, 0, played);
      start_monitor(played);
    endtask

    task body();
      hce_scenario scenario;
      longint      offsets[$];
      longint      base;
      longint      last;
      longint      first;
      longint      lane;

      read_play_config();
      tones_both(150000);
      capture(1);

      // Exactly S_MIN applies, S_MIN - 1 is late, the limit grows from
      // itself, a late last group of the scenario ends playback
      lane = $urandom_range(3);
      base = s_min + lane;
      offsets = '{s_min, 0, 0, 0, 0, 0, 0, 0, 0};
      offsets[0] = s_min;
      offsets[1] = offsets[0] + s_min;
      offsets[2] = offsets[1] + s_min - 1;
      offsets[3] = offsets[1] + 2 * s_min;
      offsets[4] = offsets[3] + 60 + lane;
      offsets[5] = offsets[4] + s_min + 30;
      offsets[6] = offsets[3] + 3 * s_min - 1;
      offsets[7] = offsets[3] + 4 * s_min;
      offsets[8] = offsets[7] + 50 + lane;
      scenario = from_offsets(offsets, 1);
      play_bank(scenario, '{0, 0, 1, 0, 1, 1, 1, 0, 1}, "spacing");
      first = scenario.groups[0].time_value;
      last = scenario.groups[$].complete;
      scoreboard.check(last == scenario.groups[7].time_value + s_min,
                       "late last group completes at the limit");
      until_clock(scenario.groups[$].time_value / 4 + 4);
      expect_flag(HCE_ST_PLAY_END, 0, "late last group not complete at its own time", last / 4);
      expect_seq(PLAY_SEQ_RUNNING | play_seq_bank(0), "waiting for the limit", last / 4);
      after_sample(last);
      expect_flags((32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_BANK0_FREE)
                   | (32'd1 << HCE_ST_UNDERRUN), (32'd1 << HCE_ST_PLAY_END)
                   | (32'd1 << HCE_ST_BANK0_FREE), "late last group of the scenario");
      expect_seq(0, "idle after a late last group");
      stop_monitor();
      ideal_window(first - 200, last + 400, "groups in time and late");

      // Late last group of a bank, the other bank not armed
      offsets = '{s_min + lane, s_min + lane + 60};
      scenario = from_offsets(offsets, 0);
      play_bank(scenario, '{0, 1}, "bank end");
      last = scenario.groups[$].complete;
      until_clock(scenario.groups[$].time_value / 4 + 4);
      expect_flag(HCE_ST_UNDERRUN, 0, "late last group of a bank not complete at its own time",
                  last / 4);
      after_sample(last);
      expect_flags((32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_BANK0_FREE)
                   | (32'd1 << HCE_ST_UNDERRUN), (32'd1 << HCE_ST_BANK0_FREE)
                   | (32'd1 << HCE_ST_UNDERRUN), "late last group of a bank");
      expect_seq(0, "idle after the underrun");
      stop_monitor();

      // A late first group and late groups in a row
      offsets = '{s_min - 1 - $urandom_range(s_min - 1), s_min + 10, 2 * s_min + 20,
                  4 * s_min, 5 * s_min - 1 - lane, 6 * s_min};
      scenario = from_offsets(offsets, 1);
      play_bank(scenario, '{1, 1, 1, 0, 1, 0}, "late runs");
      last = scenario.groups[$].complete;
      after_sample(last);
      expect_flags((32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_UNDERRUN),
                   32'd1 << HCE_ST_PLAY_END, "late runs");
      expect_seq(0, "idle after the late runs");
      stop_monitor();
      ideal_window(scenario.groups[0].time_value - 200, last + 400, "late runs");

      // Full groups from the first sample allowed, started right after
      // the arm
      scenario = new();
      for (int index = 0; index < 3; index++)
        scenario.groups.push_back(make_group(12, (index + 1) * s_min, 1));
      scenario.groups[$].last_scenario = 1;
      scenario.chunk_groups.push_back(3);
      play_bank(scenario, '{0, 0, 0}, "full groups");
      last = scenario.groups[$].complete;
      after_sample(last);
      expect_flags((32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_UNDERRUN),
                   32'd1 << HCE_ST_PLAY_END, "full groups");
      stop_monitor();
      ideal_window(scenario.groups[0].time_value - 200, last + 400, "full groups");
      capture(0);
      scoreboard.check(monitor_checks >= 18, $sformatf("%0d groups checked", monitor_checks));
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // play_ownership: refusals while the sequencer owns a bank or plays
  // ==========================================================================
  class hce_test_play_ownership extends hce_play_test;
    function new(hce_env env);
      super.new("play_ownership", env);
    endfunction

    task refusals_while_busy(string what);
      hce_axi_item item;
      expect_refused(HCE_REG_COMMIT_CTRL, 12'($urandom_range(12'hFFF, 1)), HCE_ST_PROG_ERR,
                     {what, ": host commit"});
      expect_refused(hce_stage_addr($urandom_range(11), $urandom_range(15)), $urandom,
                     HCE_ST_PROG_ERR, {what, ": staging write"});
      expect_refused(HCE_REG_PLAY_CTRL, 1, HCE_ST_PROG_ERR, {what, ": start"});
      expect_refused(HCE_REG_PLAY_CTRL, 2, HCE_ST_PROG_ERR, {what, ": arm for trigger"});
      expect_refused(HCE_REG_BANK0_ARM, 1 + $urandom_range(5), HCE_ST_PROG_ERR,
                     {what, ": arm of the owned bank 0"});
      expect_refused(play_ram_addr(0, $urandom_range(5), $urandom_range(15)), $urandom,
                     HCE_ST_PROG_ERR, {what, ": write to the owned bank 0"});
      expect_accepted(HCE_REG_COMMIT_CTRL, 32'h8000_0000, {what, ": cancel"}, item);
      expect_seq(play_seq_bank(0) | ((what == "armed") ? PLAY_SEQ_ARMED : PLAY_SEQ_RUNNING),
                 what);
    endtask

    task body();
      hce_scenario   scenario;
      hce_play_group played[$];
      hce_axi_item   item;
      hce_tap_record record;
      bit [31:0]     value;
      longint        time_value;
      longint        start_sample;
      int            count;

      read_play_config();
      tones_both();

      // Bank 0 scenario of six groups, the last of two or more records, and
      // one record behind it that ends no group
      scenario = new();
      for (int index = 0; index < 6; index++)
        scenario.groups.push_back(make_group($urandom_range(4, (index == 5) ? 2 : 1),
                                             3000 + 600 * index));
      scenario.groups[$].last_scenario = 1;
      scenario.chunk_groups.push_back(6);
      load_chunk(scenario, 0, 0);
      count = scenario.records(0);
      record = play_record(5);
      record.control_flags = 2'b00;
      for (int word = 0; word < 16; word++)
        write_ok(play_ram_addr(0, count, word), record.word(word));

      // Arming refusals
      expect_refused(HCE_REG_BANK0_ARM, 0, HCE_ST_PROG_ERR, "count 0");
      expect_refused(HCE_REG_BANK0_ARM, 129, HCE_ST_PROG_ERR, "count 129");
      expect_refused(HCE_REG_BANK0_ARM, count - 1, HCE_ST_PROG_ERR,
                     "last record without LAST_GROUP");
      expect_refused(HCE_REG_BANK0_ARM, count + 1, HCE_ST_PROG_ERR,
                     "record past the last group");
      expect_seq(0, "no bank armed after refusals");
      record = play_record(3);
      record.control_flags = 2'b01;
      for (int word = 0; word < 16; word++)
        write_ok(play_ram_addr(1, 127, word), record.word(word));
      expect_accepted(HCE_REG_BANK1_ARM, 128, "count 128", item);
      expect_refused(HCE_REG_BANK1_ARM, 128, HCE_ST_PROG_ERR, "owned bank 1 armed again");
      expect_refused(play_ram_addr(1, 127, $urandom_range(15)), $urandom, HCE_ST_PROG_ERR,
                     "write to the owned bank 1");
      read(play_ram_addr(1, 127, HCE_W_CONTROL), item);
      scoreboard.check(item.rdata == record.word(HCE_W_CONTROL), "owned record unchanged");
      expect_accepted(HCE_REG_PLAY_CTRL, 4, "stop while idle", item);
      after_sample(4 * now());
      expect_seq(0, "bank 1 returned by the stop");
      expect_flag(HCE_ST_BANK1_FREE, 1, "bank 1 returned by the stop");
      clear_flags('1);
      arm_ok(0, count);
      expect_seq(play_seq_bank(0), "bank 0 armed");
      expect_refused(HCE_REG_BANK0_ARM, count, HCE_ST_PROG_ERR, "owned bank 0 armed again");
      expect_refused(play_ram_addr(0, $urandom_range(count - 1), $urandom_range(15)), $urandom,
                     HCE_ST_PROG_ERR, "write to the armed bank 0");
      expect_accepted(play_ram_addr(1, $urandom_range(127), $urandom_range(15)), $urandom,
                      "write to the free bank 1", item);

      // Start while a host commit is pending
      stage(4, fixed_tap(mu_delay($urandom_range(100), 0), 3000, 0));
      time_value = plan(600, $urandom_range(3));
      commit_ok(time_value, 12'h010);
      expect_seq(PLAY_SEQ_PENDING | play_seq_bank(0), "commit pending");
      clear_flags('1);
      write(HCE_REG_PLAY_CTRL, 1, item);
      scoreboard.check(item.resp == PLAY_SLVERR, "start with a pending commit refused");
      expect_flags((32'd1 << HCE_ST_BUSY) | (32'd1 << HCE_ST_PROG_ERR), 32'd1 << HCE_ST_BUSY,
                   "start with a pending commit");
      write(HCE_REG_PLAY_CTRL, 2, item);
      scoreboard.check(item.resp == PLAY_SLVERR, "arm with a pending commit refused");
      read(hce_stage_addr(4, HCE_W_GAIN), item);
      scoreboard.check(item.rdata == staged[4][HCE_W_GAIN], "staging kept by a refused start");
      wait_applied();
      pending_time = -1;
      expect_seq(play_seq_bank(0), "commit applied");

      // Trigger-armed wait
      clear_flags('1);
      write(HCE_REG_PLAY_CTRL, 2, item);
      scoreboard.check(item.resp == PLAY_OKAY, "arm for trigger");
      forget_staging();
      read(hce_stage_addr(4, HCE_W_GAIN), item);
      scoreboard.check(item.rdata == 0, "staging cleared by the arm");
      refusals_while_busy("armed");
      check_ram(0, 0, count, "armed bank");

      // Playback
      env.trigger.pulse($urandom_range(3, 1), 2);
      clocks(6);
      start_sample = 4 * env.trigger.seen[$];
      scenario.predict(start_sample, s_min);
      played_groups(scenario, 0, played);
      expect_start_time(start_sample, "trigger start");
      refusals_while_busy("running");
      check_ram(0, 0, (count < 8) ? count : 8, "playing bank");
      check_ram(1, 127, 1, "free bank");
      expect_refused(HCE_REG_BANK1_ARM, 0, HCE_ST_PROG_ERR, "count 0 while playing");
      expect_refused(HCE_REG_BANK1_ARM, 129, HCE_ST_PROG_ERR, "count 129 while playing");
      read_data(play_ram_addr(1, 127, HCE_W_CONTROL), value);
      scoreboard.check(value[HCE_C_LAST_GROUP], "bank 1 record 127 ends a group");
      arm_ok(1, 128);
      expect_seq(PLAY_SEQ_RUNNING | play_seq_bank(0) | play_seq_bank(1), "both banks owned",
                 played[$].complete / 4);
      start_monitor(played);

      // Scenario end returns both banks
      after_sample(played[$].complete);
      expect_flags((32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_BANK0_FREE)
                   | (32'd1 << HCE_ST_BANK1_FREE), (32'd1 << HCE_ST_PLAY_END)
                   | (32'd1 << HCE_ST_BANK0_FREE) | (32'd1 << HCE_ST_BANK1_FREE),
                   "both banks back at the end");
      expect_seq(0, "idle");
      stop_monitor();

      // The host owns everything again
      write_ok(play_ram_addr(0, 0, HCE_W_RESERVED), $urandom);
      stage(7, fixed_tap(mu_delay($urandom_range(100), 0), -2500, 1000, $urandom));
      commit_ok(plan(80, $urandom_range(3)), 12'h080);
      wait_applied();
      clocks(100);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // play_trigger: start at the trigger
  // ==========================================================================
  class hce_test_play_trigger extends hce_play_test;
    function new(hce_env env);
      super.new("play_trigger", env);
    endfunction

    function hce_scenario build(int groups, longint first);
      hce_scenario scenario;
      longint      offset;
      scenario = new();
      offset = first;
      for (int index = 0; index < groups; index++) begin
        scenario.groups.push_back(make_group($urandom_range(3, 1), offset, 1));
        offset += s_min + $urandom_range(300);
      end
      scenario.groups[$].last_scenario = 1;
      scenario.chunk_groups.push_back(groups);
      return scenario;
    endfunction

    task body();
      hce_scenario   scenario;
      hce_play_group played[$];
      hce_axi_item   item;
      bit [31:0]     low;
      bit [31:0]     high;
      longint        start_sample;
      longint        trigger_time;
      longint        first;

      read_play_config();
      tones_both(150000);
      capture(1);
      write_ok(HCE_REG_IRQ_EN, (32'd1 << HCE_ST_TRIG) | (32'd1 << HCE_ST_PLAY_END));

      // A trigger without arming starts nothing
      scenario = build($urandom_range(6, 3), s_min);
      load_chunk(scenario, 0, 0);
      arm_ok(0, scenario.records(0));
      env.trigger.pulse($urandom_range(4, 1), 2);
      clocks(8);
      expect_flag(HCE_ST_TRIG, 1, "trigger before arming");
      expect_seq(play_seq_bank(0), "not armed for the trigger");
      clear_flags('1);

      // Armed, started by the trigger with S0 at the trigger time
      write(HCE_REG_PLAY_CTRL, 2, item);
      scoreboard.check(item.resp == PLAY_OKAY, "arm for trigger accepted");
      forget_staging();
      expect_seq(PLAY_SEQ_ARMED | play_seq_bank(0), "waiting for the trigger");
      clocks($urandom_range(300, 20));
      expect_seq(PLAY_SEQ_ARMED | play_seq_bank(0), "still waiting");
      env.trigger.pulse($urandom_range(4, 1), 1);
      start_sample = 4 * env.trigger.seen[$];
      scenario.predict(start_sample, s_min);
      apply_in_time(scenario);
      played_groups(scenario, 0, played);
      start_monitor(played);
      first = played[0].time_value;
      until_clock(start_sample / 4 + 6);
      expect_start_time(start_sample, "trigger");
      expect_seq(PLAY_SEQ_RUNNING | play_seq_bank(0), "started by the trigger");

      // A second trigger during playback moves TRIG, not S0
      until_clock(played[played.size() / 2].complete / 4 + 8);
      env.trigger.pulse($urandom_range(4, 1), 1);
      trigger_time = 4 * env.trigger.seen[$];
      clocks(6);
      read_data(HCE_REG_TRIG_LO, low);
      read_data(HCE_REG_TRIG_HI, high);
      scoreboard.check({high, low} == trigger_time, "TRIG time of the second trigger");
      expect_start_time(start_sample, "after a second trigger");
      after_sample(played[$].complete);
      expect_flags((32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_LATE),
                   32'd1 << HCE_ST_PLAY_END, "trigger playback");
      expect_seq(0, "idle");
      stop_monitor();
      ideal_window(first - 200, played[$].complete + 300, "trigger playback");

      // Start and arm in one write, start first
      clear_flags('1);
      scenario = build($urandom_range(4, 2), s_min + $urandom_range(200));
      load_chunk(scenario, 0, 0);
      arm_ok(0, scenario.records(0));
      write_ok(hce_stage_addr(6, HCE_W_RESERVED), $urandom | 1);
      start(start_sample, 3);
      read_data(hce_stage_addr(6, HCE_W_RESERVED), low);
      scoreboard.check(low == 0, "staging cleared by the start");
      expect_start_time(start_sample, "start and arm together");
      expect_seq(PLAY_SEQ_RUNNING | play_seq_bank(0), "started at once");
      scenario.predict(start_sample, s_min);
      apply_in_time(scenario);
      played_groups(scenario, 0, played);
      start_monitor(played);
      env.trigger.pulse($urandom_range(4, 1), 1);
      after_sample(played[$].complete);
      expect_start_time(start_sample, "trigger during a started playback");
      expect_flag(HCE_ST_PLAY_END, 1, "started playback");
      stop_monitor();
      ideal_window(played[0].time_value - 200, played[$].complete + 300, "start and arm");

      // Trigger right after the arm
      clear_flags('1);
      scenario = build(2, s_min);
      load_chunk(scenario, 0, 0);
      arm_ok(0, scenario.records(0));
      write(HCE_REG_PLAY_CTRL, 2, item);
      forget_staging();
      env.trigger.pulse(2, 1);
      start_sample = 4 * env.trigger.seen[$];
      scoreboard.check(env.trigger.seen[$] > item.accept_k, "trigger after the arm");
      scenario.predict(start_sample, s_min);
      apply_in_time(scenario);
      played_groups(scenario, 0, played);
      start_monitor(played);
      after_sample(played[$].complete);
      expect_start_time(start_sample, "quick trigger");
      expect_flag(HCE_ST_PLAY_END, 1, "quick trigger");
      stop_monitor();
      ideal_window(played[0].time_value - 100, played[$].complete + 300, "quick trigger");
      capture(0);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // play_stop: stop while armed and during playback
  // ==========================================================================
  class hce_test_play_stop extends hce_play_test;
    function new(hce_env env);
      super.new("play_stop", env);
    endfunction

    virtual function longint clock_limit();
      return 80000;
    endfunction

    function hce_scenario build(int lane);
      hce_scenario scenario;
      scenario = new();
      scenario.groups.push_back(make_group($urandom_range(3, 1), s_min + $urandom_range(100), 1));
      scenario.groups.push_back(make_group($urandom_range(3, 1), 4 * (100 + $urandom_range(50)) + lane, 1));
      scenario.groups.push_back(make_group($urandom_range(3, 1), scenario.groups[1].offset + s_min, 1));
      scenario.groups[$].last_scenario = 1;
      scenario.chunk_groups.push_back(3);
      return scenario;
    endfunction

    // Stop accepted with the second group at most lead samples ahead
    task stop_at(int lane, bit inside_lead, ref int hits[int]);
      hce_scenario   scenario;
      hce_scenario   other;
      hce_axi_item   item;
      longint        start_sample;
      longint        target;
      longint        ahead;
      int            applied;

      scenario = build(lane);
      other = build($urandom_range(3));
      load_chunk(scenario, 0, 0);
      load_chunk(other, 0, 1);
      arm_ok(0, scenario.records(0));
      arm_ok(1, other.records(0));
      clear_flags('1);
      start(start_sample);
      scenario.predict(start_sample, s_min);
      target = scenario.groups[1].time_value;
      write_at((target - commit_lead) / 4 + inside_lead, HCE_REG_PLAY_CTRL,
               (32'd1 << HCE_PLAY_STOP) | 32'($urandom_range(3)), item);
      scoreboard.check(item.resp == PLAY_OKAY, "stop gives OKAY");
      ahead = target - 4 * item.accept_k;
      if (ahead == (inside_lead ? commit_lead - 4 + lane : commit_lead + lane))
        hits[inside_lead] = 1;
      applied = (ahead < commit_lead) ? 2 : 1;
      $display("stop at clock %0d, group at %0d is %0d samples ahead: %0d groups applied",
               item.accept_k, target, ahead, applied);
      for (int index = 0; index < applied; index++)
        apply_group(scenario.groups[index]);

      // The first group is long done, the second decides COMMIT
      clear_flags(PLAY_FLAGS_GROUP);
      after_sample(target);
      expect_flags(PLAY_FLAGS_GROUP, (applied == 2) ? 32'd1 << HCE_ST_COMMIT : 0,
                   inside_lead ? "group inside the lead" : "group outside the lead");
      after_sample(target + s_min + 20);
      expect_flags((32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_UNDERRUN)
                   | (32'd1 << HCE_ST_BANK0_FREE) | (32'd1 << HCE_ST_BANK1_FREE),
                   (32'd1 << HCE_ST_BANK0_FREE) | (32'd1 << HCE_ST_BANK1_FREE),
                   inside_lead ? "stop inside the lead" : "stop outside the lead");
      expect_seq(0, "both banks back after the stop");
      ideal_window(scenario.groups[0].time_value - 100, target + 2 * s_min + 200,
                   inside_lead ? "stop inside the lead" : "stop outside the lead");
    endtask

    task body();
      hce_scenario scenario;
      hce_axi_item item;
      int          hits[int];
      int          lane;

      read_play_config();
      tones_both(150000);
      capture(1);

      // Stop while armed for the trigger
      scenario = build(0);
      load_chunk(scenario, 0, 0);
      load_chunk(scenario, 0, 1);
      arm_ok(0, scenario.records(0));
      arm_ok(1, scenario.records(0));
      clear_flags('1);
      write(HCE_REG_PLAY_CTRL, 2, item);
      forget_staging();
      expect_seq(PLAY_SEQ_ARMED | play_seq_bank(0) | play_seq_bank(1), "armed");
      clocks($urandom_range(100, 10));
      write(HCE_REG_PLAY_CTRL, 4 | $urandom_range(3), item);
      scoreboard.check(item.resp == PLAY_OKAY, "stop while armed gives OKAY");
      clocks(8);
      expect_seq(0, "disarmed");
      expect_flags((32'd1 << HCE_ST_BANK0_FREE) | (32'd1 << HCE_ST_BANK1_FREE)
                   | (32'd1 << HCE_ST_PLAY_END), (32'd1 << HCE_ST_BANK0_FREE)
                   | (32'd1 << HCE_ST_BANK1_FREE), "stop while armed");
      env.trigger.pulse($urandom_range(3, 1), 4);
      clocks(8);
      expect_seq(0, "a trigger after the stop starts nothing");
      until_output(4 * now() + 800);

      // Pending group outside and inside the commit lead
      for (int attempt = 0; attempt < 3; attempt++) begin
        lane = $urandom_range(3);
        stop_at(lane, 0, hits);
        stop_at(lane, 1, hits);
        if (attempt > 0 && hits.size() == 2)
          break;
      end
      scoreboard.check(hits.exists(0) && hits.exists(1), "stops on both sides of the lead boundary");
      capture(0);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // play_reset: reset in the middle of playback
  // ==========================================================================
  class hce_test_play_reset extends hce_play_test;
    function new(hce_env env);
      super.new("play_reset", env);
    endfunction

    function hce_scenario build(int chunks, bit fixed);
      hce_scenario scenario;
      longint      offset;
      int          groups;
      scenario = new();
      offset = s_min + $urandom_range(50);
      for (int chunk = 0; chunk < chunks; chunk++) begin
        groups = $urandom_range(10, 4);
        scenario.chunk_groups.push_back(groups);
        for (int index = 0; index < groups; index++) begin
          scenario.groups.push_back(make_group($urandom_range(4, 1), offset, fixed));
          offset += s_min + $urandom_range(200);
        end
      end
      scenario.groups[$].last_scenario = 1;
      return scenario;
    endfunction

    task check_reset_state(string what);
      bit [31:0] value;
      read_data(HCE_REG_STATUS, value);
      scoreboard.check(value == 0, $sformatf("%s: STATUS 0x%08h", what, value));
      expect_seq(0, what);
      expect_start_time(0, what);
      read_data(hce_stage_addr($urandom_range(11), $urandom_range(15)), value);
      scoreboard.check(value == 0 || env.first_write[$].addr >= HCE_REG_STAGE_BASE,
                       $sformatf("%s: staging word 0x%08h", what, value));
    endtask

    task body();
      hce_scenario   scenario;
      hce_play_group played[$];
      hce_axi_item   item;
      longint        start_sample;
      longint        middle;

      read_play_config();
      tones_both();

      // Reset while both banks play
      scenario = build(2, 0);
      load_chunk(scenario, 0, 0);
      load_chunk(scenario, 1, 1);
      arm_ok(0, scenario.records(0));
      arm_ok(1, scenario.records(1));
      start(start_sample);
      scenario.predict(start_sample, s_min);
      middle = scenario.groups[$urandom_range(scenario.groups.size() - 2, 1)].time_value;
      until_clock(middle / 4 - $urandom_range(30));
      reset($urandom_range(6, 1));
      forget_ram();
      check_reset_state("reset during playback");
      clocks(300);

      // Reset while waiting for the trigger
      scenario = build(1, 0);
      load_chunk(scenario, 0, 0);
      arm_ok(0, scenario.records(0));
      write(HCE_REG_PLAY_CTRL, 2, item);
      clocks($urandom_range(60, 5));
      reset($urandom_range(6, 1));
      forget_ram();
      check_reset_state("reset while armed");
      env.trigger.pulse(2, 4);
      clocks(8);
      expect_seq(0, "trigger after the reset");

      // A full playback after the reset
      tones_both(150000);
      capture(1);
      scenario = build(2, 1);
      load_chunk(scenario, 0, 0);
      load_chunk(scenario, 1, 1);
      arm_ok(0, scenario.records(0));
      arm_ok(1, scenario.records(1));
      clear_flags('1);
      start(start_sample);
      scenario.predict(start_sample, s_min);
      apply_in_time(scenario);
      played_groups(scenario, 1, played);
      start_monitor(played);
      after_sample(played[$].complete);
      expect_flags((32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_UNDERRUN)
                   | (32'd1 << HCE_ST_BANK0_FREE) | (32'd1 << HCE_ST_BANK1_FREE),
                   (32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_BANK0_FREE)
                   | (32'd1 << HCE_ST_BANK1_FREE), "playback after reset");
      expect_seq(0, "idle after playback");
      stop_monitor();
      ideal_window(played[0].time_value - 200, played[$].complete + 300, "playback after reset");
      capture(0);
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // play_random: random scenarios and refill timing
  // ==========================================================================
  typedef enum int {
    FINISH_SCENARIO,
    FINISH_UNDERRUN,
    FINISH_STOP,
    FINISH_OVERSIZE
  } hce_play_finish_e;

  class hce_test_play_random extends hce_play_test;
    function new(hce_env env);
      super.new("play_random", env);
    endfunction

    virtual function longint clock_limit();
      return 150000;
    endfunction

    function int random_size();
      case ($urandom_range(9))
        0, 1, 2: return 1;
        3, 4:    return 2;
        5:       return 3;
        6:       return 12;
        default: return $urandom_range(11, 4);
      endcase
    endfunction

    // Chunks of at most 128 records, group spacing mostly at or above S_MIN
    function hce_scenario build(int groups, bit oversize);
      hce_scenario   scenario;
      hce_play_group group;
      longint        offset;
      int            records;
      int            size;
      scenario = new();
      offset = ($urandom_range(9) == 0) ? $urandom_range(s_min) : s_min + $urandom_range(400);
      scenario.chunk_groups.push_back(0);
      for (int index = 0; index < groups; index++) begin
        size = (oversize && index == 0) ? 13 : random_size();
        if (records + size > HCE_SCEN_BANK_RECORDS
            || (scenario.chunk_groups[$] > 0 && $urandom_range(5) == 0)) begin
          scenario.chunk_groups.push_back(0);
          records = 0;
        end
        group = make_group(size, offset, 0, 1);
        scenario.groups.push_back(group);
        scenario.chunk_groups[$]++;
        records += size;
        case ($urandom_range(9))
          0:       offset += $urandom_range(s_min - 1);
          1:       offset += s_min;
          default: offset += s_min + $urandom_range(64 * size + 600);
        endcase
      end
      if ($urandom_range(3) != 0)
        scenario.groups[$].last_scenario = 1;
      else
        scenario.groups[$urandom_range(scenario.groups.size() - 1)].last_scenario = 1;
      return scenario;
    endfunction

    task refill(hce_scenario scenario, int chunk, ref longint arm_k[$], input longint give_up);
      hce_axi_item items[$];
      hce_axi_item arm_item;
      bit [31:0]   value;
      int          bank;
      bank = chunk % 2;
      forever begin
        read_data(HCE_REG_SEQ_STATE, value);
        if (!value[HCE_SEQ_BANK0_SEQ + bank] || now() > give_up)
          break;
        clocks($urandom_range(20, 1));
      end
      if (value[HCE_SEQ_BANK0_SEQ + bank])
        return;
      clocks($urandom_range(3) == 0 ? $urandom_range(400) : $urandom_range(20));
      fast.burst_wanted = $urandom_range(1);
      put_chunk(scenario, chunk, bank, items);
      arm_item = env.axi.push_write(play_arm_addr(bank), scenario.records(chunk));
      items.push_back(arm_item);
      settle_writes(items, $sformatf("chunk %0d", chunk));
      fast.burst_wanted = 0;
      arm_k.push_back(arm_item.accept_k);
    endtask

    task one_scenario(int round);
      hce_scenario   scenario;
      hce_play_group played[$];
      hce_axi_item   item;
      hce_play_finish_e reason;
      longint        arm_k[$];
      longint        start_sample;
      longint        last;
      longint        stop_k;
      longint        stop_high;
      bit            oversize;
      bit [31:0]     owned;
      int            end_group;
      int            end_chunk;
      int            visible;

      oversize = $urandom_range(5) == 0;
      scenario = build($urandom_range(30, 4), oversize);
      clear_flags('1);
      load_chunk(scenario, 0, 0, $urandom_range(1));
      arm_ok(0, scenario.records(0));
      if (scenario.chunks() > 1) begin
        load_chunk(scenario, 1, 1, $urandom_range(1));
        arm_ok(1, scenario.records(1));
      end
      start(start_sample);
      scenario.predict(start_sample, s_min);
      arm_k = '{0, 0};
      owned = (32'd1 << HCE_ST_BANK0_FREE) | ((scenario.chunks() > 1) ? 32'd1 << HCE_ST_BANK1_FREE : 0);

      // End of the scenario by the rules
      reason = FINISH_SCENARIO;
      end_group = scenario.groups.size() - 1;
      foreach (scenario.groups[index])
        if (scenario.groups[index].last_scenario) begin
          end_group = index;
          break;
        end
      if (oversize) begin
        reason = FINISH_OVERSIZE;
        end_group = -1;
      end else if ($urandom_range(3) == 0) begin
        stop_high = scenario.groups[end_group].complete;
        if (scenario.chunk_end(0) < stop_high)
          stop_high = scenario.chunk_end(0);
        stop_k = $urandom_range(stop_high / 4 - 20, scenario.groups[0].time_value / 4 - 30);
        if (stop_k > now() + 4 && stop_k < stop_high / 4 - 16)
          reason = FINISH_STOP;
      end
      $display("round %0d: %0d groups in %0d chunks, S0 %0d, %s", round, scenario.groups.size(),
               scenario.chunks(), start_sample, reason.name());

      // Groups that complete inside the lead of the stop are kept, a late
      // group by its limit. The stop is accepted at stop_k or later.
      visible = end_group;
      if (reason == FINISH_STOP) begin
        visible = -1;
        foreach (scenario.groups[index])
          if (index <= end_group && scenario.groups[index].complete < 4 * stop_k + commit_lead)
            visible = index;
      end
      if (end_group >= 0) begin
        for (int index = 0; index <= end_group; index++)
          played.push_back(scenario.groups[index]);
        end_chunk = scenario.chunk_of(end_group);
        start_monitor(played, 1, (reason == FINISH_STOP) ? visible
                                 : scenario.last_group((end_chunk < 1) ? end_chunk : 1));
      end

      if (reason == FINISH_STOP) begin
        until_clock(stop_k);
        write(HCE_REG_PLAY_CTRL, 4, item);
        end_group = -1;
        foreach (scenario.groups[index])
          if (scenario.groups[index].complete < 4 * item.accept_k + commit_lead
              && index <= visible + 1)
            end_group = index;
        last = 4 * item.accept_k + commit_lead;
        $display("round %0d: stop at clock %0d", round, item.accept_k);
      end else if (reason == FINISH_SCENARIO) begin

        // Refills as the banks come free
        for (int chunk = 2; chunk <= end_chunk; chunk++) begin
          refill(scenario, chunk, arm_k, scenario.chunk_end(chunk - 1) / 4 + 50);
          if (arm_k.size() <= chunk
              || 4 * arm_k[chunk] + commit_lead > scenario.chunk_end(chunk - 1)) begin
            reason = FINISH_UNDERRUN;
            end_group = scenario.last_group(chunk - 1);
            break;
          end
          monitor_limit = scenario.last_group(chunk);
        end
        last = scenario.groups[end_group].complete;
      end else begin
        last = scenario.groups[0].complete;
      end
      after_sample(last + 40);
      stop_monitor();
      $display("round %0d: ends by %s near sample %0d", round, reason.name(), last);
      case (reason)
        FINISH_SCENARIO:
          expect_flags((32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_UNDERRUN)
                       | (32'd1 << HCE_ST_PROG_ERR), 32'd1 << HCE_ST_PLAY_END, "scenario end");
        FINISH_UNDERRUN:
          expect_flags((32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_UNDERRUN)
                       | (32'd1 << HCE_ST_PROG_ERR), 32'd1 << HCE_ST_UNDERRUN, "underrun");
        FINISH_OVERSIZE:
          expect_flags((32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_UNDERRUN)
                       | (32'd1 << HCE_ST_PROG_ERR) | (32'd1 << HCE_ST_COMMIT) | owned,
                       (32'd1 << HCE_ST_PROG_ERR) | owned, "group of 13 records");
        default:
          expect_flags((32'd1 << HCE_ST_PLAY_END) | (32'd1 << HCE_ST_UNDERRUN)
                       | (32'd1 << HCE_ST_PROG_ERR) | owned, owned, "stop");
      endcase
      if (reason != FINISH_UNDERRUN)
        expect_seq(0, "idle after the round");

      // A bank armed after an underrun stays armed until a stop
      write(HCE_REG_PLAY_CTRL, 4, item);
      clocks(8);
      expect_seq(0, "idle after the closing stop");
      clocks($urandom_range(200, 20));
    endtask

    task body();
      read_play_config();
      tones_both();
      for (int round = 0; round < 6; round++) begin
        one_scenario(round);
        if ($urandom_range(2) == 0)
          tones_both();
      end
      scoreboard.check(monitor_checks > 0, "groups checked by the monitor");
      finish_checks();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================
  function automatic hce_test_base hce_make_play_test(string name, hce_env env);
    hce_test_play_swaps     play_swaps;
    hce_test_play_swaps     play_swaps_fast;
    hce_test_play_underrun  play_underrun;
    hce_test_play_late      play_late;
    hce_test_play_ownership play_ownership;
    hce_test_play_trigger   play_trigger;
    hce_test_play_stop      play_stop;
    hce_test_play_reset     play_reset;
    hce_test_play_random    play_random;
    case (name)
      "play_swaps": begin
        play_swaps = new(env);
        return play_swaps;
      end
      "play_swaps_fast": begin
        play_swaps_fast = new(env, "play_swaps_fast", 1);
        return play_swaps_fast;
      end
      "play_underrun": begin
        play_underrun = new(env);
        return play_underrun;
      end
      "play_late": begin
        play_late = new(env);
        return play_late;
      end
      "play_ownership": begin
        play_ownership = new(env);
        return play_ownership;
      end
      "play_trigger": begin
        play_trigger = new(env);
        return play_trigger;
      end
      "play_stop": begin
        play_stop = new(env);
        return play_stop;
      end
      "play_reset": begin
        play_reset = new(env);
        return play_reset;
      end
      "play_random": begin
        play_random = new(env);
        return play_random;
      end
      default: return null;
    endcase
  endfunction

endpackage
