// ============================================================================
// hce_cir_tests_host.sv  Host path tests of the CIR accumulator top
// ============================================================================

`timescale 1ps/1ps

package hce_cir_tests_host_pkg;

  import hce_cir_tb_pkg::*;
  import hce_cir_tests_pkg::*;

  // ==========================================================================
  // Common steps
  // ==========================================================================
  virtual class hce_cir_host_test extends hce_cir_run_test;
    function new(string name, hce_cir_env env);
      super.new(name, env);
    endfunction

    // A short valid run with a drawn channel, P of 64 to 256
    function hce_cir_config short_config();
      hce_cir_config value;
      value = draw(256, 512);
      draw_channel(value);
      return value;
    endfunction

    // Runs the start that the model accepted to DONE and reads it out, or
    // aborts it when the test has no use for its results
    task finish_run(hce_cir_config value, string what, bit read_results = 1);
      hce_cir_run_t run;
      run = model_run();
      if (!run.valid)
        return;
      if (run.t0 < 0) begin
        pulse_trigger(now() + 3, 2);
        clocks(4);
      end
      wait_done(what);
      if (read_results)
        read_out(value.period());
    endtask

    task settle();
      wait_writes();
      clocks(2);
    endtask
  endclass

  // ==========================================================================
  // config_before_start: a configuration write to a valid and an invalid
  // value in each of the clocks just before a start
  // ==========================================================================
  class hce_cir_test_config_before_start extends hce_cir_host_test;
    int unsigned gaps_hit[5];

    function new(hce_cir_env env);
      super.new("config_before_start", env);
    endfunction

    virtual function longint clock_limit();
      return 200000;
    endfunction

    // The register under test and its new value. kind: 0 K, 1 S, 2 N,
    // 3 noise window, 4 search length, 5 start time.
    function void change(hce_cir_config value, int kind, bit good, output bit [14:0] addr,
                         output bit [31:0] data);
      hce_cir_config next;
      next = value.copy();
      case (kind)
        0: begin
          next.code_len = good ? $urandom_range(16, 2) : ($urandom_range(1) ? 0 : 127);
          addr = HCE_CIR_CODE_LEN;
        end
        1: begin
          next.spacing = good ? $urandom_range(16, 2) : ($urandom_range(1) ? 0 : 17);
          if (!good && $urandom_range(2) == 0)
            next.spacing = 1;
          addr = HCE_CIR_SPACING;
        end
        2: begin
          next.symbols = good ? $urandom_range(3, 1) : ($urandom_range(1) ? 0 : 4097);
          addr = HCE_CIR_SYMBOLS;
        end
        3: begin
          next.noise_start = good ? $urandom_range(value.period() - 1) : value.period();
          next.noise_log = good ? $urandom_range(value.log_limit()) : value.log_limit();
          if (!good && $urandom_range(1) == 1) begin
            next.noise_start = 0;
            next.noise_log = value.log_limit() + 1;
          end
          addr = HCE_CIR_NOISE_WIN;
        end
        4: begin
          next.search = good ? $urandom_range(value.search_limit(), 1)
                             : ($urandom_range(1) ? 0 : value.search_limit() + 1);
          addr = HCE_CIR_SEARCH;
        end
        default: begin
          addr = HCE_CIR_START_LO;
        end
      endcase
      data = next.word(addr);
    endfunction

    task body();
      hce_cir_config   value;
      hce_cir_axi_item change_item;
      hce_cir_axi_item start_item;
      bit [14:0]       addr;
      bit [31:0]       data;
      int              gap;
      int              mode;
      longint          x;
      bit              good;
      bit              flip;

      // Every register in each of the four clocks before the start, two of
      // them with a valid value and two with an invalid one
      for (int kind = 0; kind < 6; kind++) begin
        flip = $urandom_range(1);
        for (gap = 1; gap <= 4; gap++) begin
          good = gap[0] ^ flip;

          // A valid base, P = 256, that K = 127 or S = 1 make invalid
          value = sized(8, 8, 1);
          value.noise_log = 4;
          value.search = 16;
          draw_channel(value);
          cfg = value;
          env.axi.set_burst(1);
          configure(value, 0);
          settle();

          x = now() + 6;
          mode = HCE_CIR_START_NOW;
          if (kind == 5) begin
            // START_TIME half by half: the low word goes last, at the gap
            mode = HCE_CIR_START_AT_TIME;
            value.start_time = 4 * (x + gap + HCE_CIR_LEAD + $urandom_range(30));
            if (!good)
              value.start_time = ($urandom_range(1) == 1) ? 4 * (x + gap + HCE_CIR_LEAD) - 4
                                                          : value.start_time + $urandom_range(3, 1);
            void'(write(HCE_CIR_START_HI, value.start_time[63:32], 4'hF, x - 1));
            addr = HCE_CIR_START_LO;
            data = value.start_time[31:0];
          end else begin
            change(value, kind, good, addr, data);
          end
          change_item = write(addr, data, 4'hF, x);
          start_item = start(mode, x + gap);
          wait_accepted(start_item);
          wait_item(change_item);
          if (start_item.accept_k - change_item.accept_k <= 4)
            gaps_hit[start_item.accept_k - change_item.accept_k]++;
          $display("write 0x%08h to 0x%04h (%s) at clock %0d, start mode %0d at %0d: model %s",
                   data, addr, good ? "valid" : "invalid", change_item.accept_k, mode,
                   start_item.accept_k, (start_item.expected_resp == HCE_CIR_OKAY) ? "OKAY" : "SLVERR");
          scoreboard.check(start_item.accept_k - change_item.accept_k == gap,
                           $sformatf("start %0d clocks after the write, planned %0d",
                                     start_item.accept_k - change_item.accept_k, gap));
          wait_item(start_item);
          if (start_item.expected_resp == HCE_CIR_OKAY) begin
            if (kind < 5)
              void'(read(addr));
            if (addr == HCE_CIR_CODE_LEN)
              value.code_len = data;
            if (addr == HCE_CIR_SPACING)
              value.spacing = data;
            env.axi.set_random(0, 100);
            finish_run(value, $sformatf("run after a write to 0x%04h", addr));
          end
          void'(read(HCE_CIR_STATUS));
          void'(write(HCE_CIR_STATUS, 32'h1F));
        end
      end
      for (int gap_index = 1; gap_index <= 4; gap_index++)
        $display("starts %0d clocks after the write: %0d", gap_index, gaps_hit[gap_index]);
    endtask
  endclass

  // ==========================================================================
  // start_busy: two starts back to back, a start while busy, CIR reads while
  // busy and next to a start
  // ==========================================================================
  class hce_cir_test_start_busy extends hce_cir_host_test;
    function new(hce_cir_env env);
      super.new("start_busy", env);
    endfunction

    virtual function longint clock_limit();
      return 150000;
    endfunction

    task body();
      hce_cir_config   value;
      hce_cir_axi_item first;
      hce_cir_axi_item second;
      hce_cir_axi_item reads[$];
      hce_cir_axi_item item;
      hce_cir_run_t    run;
      longint          x;
      int              tau;

      // A finished run, so that RESULT_VALID is set before the starts below
      value = short_config();
      env.axi.set_random(1, 80);
      run_once(value, HCE_CIR_START_NOW, "first run", run);

      // Two starts in consecutive clocks, with CIR reads around them
      for (int pass = 0; pass < 3; pass++) begin
        value = short_config();
        value.start_time = 4 * (now() + 300);
        cfg = value;
        env.axi.set_burst(1);
        configure(value, 1);
        settle();
        x = now() + 6;
        tau = $urandom_range(value.period() - 1);
        reads.delete();
        for (int offset = -1; offset <= 2; offset++)
          reads.push_back(read(15'(HCE_CIR_WINDOW + 8 * tau + 4 * (offset & 1)), x + offset));
        first = start(random_mode(), x);
        second = start(random_mode(), x + 1);
        wait_item(second);
        foreach (reads[index])
          wait_item(reads[index]);
        scoreboard.check(second.accept_k == first.accept_k + 1, "starts in consecutive clocks");
        scoreboard.check(first.resp == 2'(HCE_CIR_OKAY) && second.resp == 2'(HCE_CIR_SLVERR),
                         $sformatf("consecutive starts answered %0d then %0d", first.resp, second.resp));
        foreach (reads[index])
          $display("CIR read of tau %0d accepted at clock %0d, %0d after the start: resp %0d data 0x%08h",
                   tau, reads[index].accept_k, reads[index].accept_k - first.accept_k,
                   reads[index].resp, reads[index].rdata);

        // A start in every phase of the run is refused as BUSY, and CIR
        // reads are refused until DONE
        run = model_run();
        if (run.t0 < 0)
          pulse_trigger(now() + 2, 3);
        env.axi.set_random(2, 70);
        while (1) begin
          run = model_run();
          if (run.d >= 0 && now() >= run.d - 40)
            break;
          item = start(random_mode());
          void'(read(15'(HCE_CIR_WINDOW + 8 * $urandom_range(2047) + 4 * $urandom_range(1))));
          void'(read(HCE_CIR_STATE));
          wait_item(item);
          run = model_run();
          if (run.d >= 0 && run.d - 40 - now() < 120)
            clocks((run.d - 40 - now() > 1) ? $urandom_range(int'(run.d - 40 - now()), 1) : 1);
          else
            clocks($urandom_range(120, 1));
        end
        // A start one clock before DONE is refused as BUSY, one in the
        // clock of DONE or after it is taken
        run = model_run();
        wait_writes();
        env.axi.set_burst(1);
        item = start(HCE_CIR_START_NOW, run.d + pass - 1);
        wait_item(item);
        $display("start at clock %0d, DONE at %0d: resp %0d", item.accept_k, run.d, item.resp);
        scoreboard.check(item.accept_k != run.d - 1 || item.resp == 2'(HCE_CIR_SLVERR),
                         "start in the clock before DONE refused");
        scoreboard.check(item.accept_k < run.d || item.resp == 2'(HCE_CIR_OKAY),
                         "start in the clock of DONE or after taken");
        env.axi.set_random(1, 80);
        wait_done("run after consecutive starts");
        read_out(value.period());
        void'(write(HCE_CIR_STATUS, 32'h1F));
      end
    endtask
  endclass

  // ==========================================================================
  // config_during_run: configuration writes in every phase act at the next
  // start only
  // ==========================================================================
  class hce_cir_test_config_during_run extends hce_cir_host_test;
    function new(hce_cir_env env);
      super.new("config_during_run", env);
    endfunction

    task body();
      hce_cir_config value;
      hce_cir_config other;
      hce_cir_run_t  run;
      bit            okay;
      bit [14:0]     addrs[$];
      for (int pass = 0; pass < 2; pass++) begin
        value = short_config();
        cfg = value;
        env.axi.set_random(1, 80);
        configure(value, 0);
        start_wait(HCE_CIR_START_NOW, run, okay);
        while (1) begin
          run = model_run();
          if (now() >= run.d + 3)
            break;
          // Any value, valid or not, and every configuration register
          other = draw(2048, 8192);
          other.registers(addrs);
          addrs.push_back(HCE_CIR_THRESH);
          addrs.push_back(HCE_CIR_START_LO);
          addrs.push_back(HCE_CIR_START_HI);
          addrs.shuffle();
          void'(write(addrs[0], ($urandom_range(3) == 0) ? $urandom : other.word(addrs[0])));
          void'(read(addrs[0]));
          clocks($urandom_range(40, 1));
        end
        wait_done("run with configuration writes");
        read_out(value.period());
        value = short_config();
        run_once(value, random_mode(), "next run", run);
      end
    endtask
  endclass

  // ==========================================================================
  // registers: partial strobes, unmapped addresses, read-only and reserved
  // fields, and writes to the CIR window
  // ==========================================================================
  class hce_cir_test_registers extends hce_cir_host_test;
    function new(hce_cir_env env);
      super.new("registers", env);
    endfunction

    task body();
      hce_cir_config   value;
      hce_cir_run_t    run;
      hce_cir_axi_item items[$];
      bit [14:0]       addr;
      bit [3:0]        strb;

      env.axi.set_random(2, 70, 1);
      value = short_config();
      run_once(value, HCE_CIR_START_NOW, "run before the register writes", run);

      for (int pass = 0; pass < 2; pass++) begin
        // Every register of the map and some unmapped ones, each written
        // with a partial strobe, then in full, then read back
        for (addr = 0; addr < 15'h0100; addr += 4) begin
          if (addr == HCE_CIR_CTRL)
            continue;
          strb = 4'($urandom_range(14));
          void'(write(addr | 15'($urandom_range(3)), $urandom, strb));
          void'(read(addr | 15'($urandom_range(3))));
          if (addr != HCE_CIR_STATUS || $urandom_range(1) == 1)
            void'(write(addr, $urandom));
          void'(read(addr));
        end

        // A partial strobe on CTRL starts and aborts nothing
        void'(write(HCE_CIR_CTRL, HCE_CIR_START_NOW, 4'b0001));
        void'(write(HCE_CIR_CTRL, HCE_CIR_ABORT, 4'b1110));
        void'(write(HCE_CIR_CTRL, 0));
        void'(read(HCE_CIR_CTRL));
        void'(read(HCE_CIR_STATE));

        // Unmapped space
        for (int count = 0; count < 24; count++) begin
          addr = 15'($urandom_range(15'h3FFF, 15'h0100));
          void'(write(addr, $urandom, 4'($urandom)));
          void'(read(addr));
        end

        // The CIR window refuses writes, whole or partial
        for (int count = 0; count < 8; count++) begin
          addr = 15'(HCE_CIR_WINDOW + 4 * $urandom_range(4095));
          void'(write(addr, $urandom, ($urandom_range(1) == 1) ? 4'hF : 4'($urandom)));
          void'(read(addr));
        end
        wait_writes();
        clocks(20);

        // A valid configuration again, and a run whose CIR is compared
        value = short_config();
        run_once(value, random_mode(), "run after the register writes", run);
      end
    endtask
  endclass

  // ==========================================================================
  // reset_mid_run: rst_n in every phase, with an access in the first clock
  // after reset
  // ==========================================================================
  class hce_cir_test_reset_mid_run extends hce_cir_host_test;
    function new(hce_cir_env env);
      super.new("reset_mid_run", env);
    endfunction

    virtual function longint clock_limit();
      return 150000;
    endfunction

    task body();
      hce_cir_config value;
      hce_cir_run_t  run;
      bit            okay;
      longint        target;
      int            phase;

      for (int pass = 0; pass < 4; pass++) begin
        value = draw(1024, 2048);
        draw_channel(value);
        cfg = value;
        env.axi.set_random(1, 75, 1);
        configure(value, 0);
        start_wait(random_mode(), run, okay);
        run = model_run();
        if (run.t0 < 0) begin
          pulse_trigger(now() + 3, 2);
          clocks(3);
        end
        run = model_run();

        // Traffic up to the reset: reads of the CIR window and registers
        // The random terms are cast to int, so that a run time of -1, not
        // yet known, keeps the sum signed
        phase = (run.t0 < 0) ? 0 : $urandom_range(4);
        case (phase)
          0:       target = now() + int'($urandom_range(6, 1));
          1:       target = run.t0 / 4 + int'($urandom_range(20));
          2:       target = run.m_last + int'($urandom_range(40, 1));
          3:       target = run.d - int'($urandom_range(60, 1));
          default: target = run.d + int'($urandom_range(400, 1));
        endcase
        $display("reset planned at clock %0d, case %0d, run t0 %0d m_last %0d DONE %0d", target, phase,
                 run.t0, run.m_last, run.d);
        if (phase == 4)
          for (int tau = 0; tau < 32; tau++)
            void'(read(15'(HCE_CIR_WINDOW + 8 * $urandom_range(2047))));
        while (now() < target && now() >= 0) begin
          void'(read(HCE_CIR_STATE));
          void'(write(HCE_CIR_IRQ_EN, 32'($urandom_range(31))));
          clocks($urandom_range(8, 1));
        end
        $display("reset at clock %0d, case %0d of the run started at %0d", now(), phase, run.t0);
        reset_dut($urandom_range(4, 1), 1);

        // After reset: the state is IDLE and a fresh run works
        value = short_config();
        run_once(value, random_mode(), "run after reset", run);
      end
    endtask
  endclass

  // ==========================================================================
  // trigger_window: a trigger start and a trigger at t = k - 1, k and k + 1
  // ==========================================================================
  class hce_cir_test_trigger_window extends hce_cir_host_test;
    function new(hce_cir_env env);
      super.new("trigger_window", env);
    endfunction

    task body();
      hce_cir_config   value;
      hce_cir_run_t    run;
      hce_cir_axi_item item;
      longint          x;
      int              offsets[$];
      int              seen[3];
      int              offset;
      hce_cir_axi_item trigger_time;

      offsets = '{-1, 0, 1, -1, 0, 1};
      offsets.shuffle();
      foreach (offsets[index]) begin
        value = short_config();
        cfg = value;
        env.axi.set_burst(1);
        configure(value, 0);
        settle();
        x = now() + 8;
        item = start(HCE_CIR_START_TRIGGER, x);
        pulse_trigger(x + offsets[index], $urandom_range(4, 1));
        wait_accepted(item);
        clocks(3);
        offset = int'(env.trigger.last() - item.accept_k);
        $display("trigger start accepted at clock %0d, trigger at %0d (offset %0d)", item.accept_k,
                 env.trigger.last(), offset);
        if (offset >= -1 && offset <= 1)
          seen[offset + 1]++;
        trigger_time = read(HCE_CIR_TRIG_LO);
        void'(read(HCE_CIR_TRIG_HI));
        void'(read(HCE_CIR_STATE));
        void'(read(HCE_CIR_STATUS));
        wait_item(trigger_time);
        scoreboard.check(trigger_time.rdata == 32'(4 * env.trigger.last()),
                         $sformatf("TRIG_LO 0x%08h for the trigger seen at clock %0d", trigger_time.rdata,
                                   env.trigger.last()));
        run = model_run();
        clocks(8);
        if (run.t0 < 0) begin
          // An early trigger leaves the run armed: a later one starts it
          clocks($urandom_range(20));
          pulse_trigger(now() + 2, 2);
        end
        wait_done("trigger run");
        env.axi.set_random(0, 100);
        read_out(value.period());
        void'(write(HCE_CIR_STATUS, 32'h1F));
      end
      for (int index = 0; index < 3; index++)
        scoreboard.check(seen[index] > 0, $sformatf("a trigger at offset %0d from the start",
                                                    index - 1));

      // An abort cancels an armed trigger start, so the next trigger starts
      // nothing
      value = short_config();
      env.axi.set_random(2, 70);
      configure(value, 0);
      item = start(HCE_CIR_START_TRIGGER);
      wait_item(item);
      clocks($urandom_range(20));
      item = abort();
      wait_item(item);
      pulse_trigger(now() + $urandom_range(4, 1), 2);
      clocks(30);
      item = read(HCE_CIR_STATE);
      wait_item(item);
      scoreboard.check(item.rdata[2:0] == HCE_CIR_IDLE,
                       $sformatf("trigger after an abort leaves the phase IDLE, STATE 0x%03h", item.rdata));
    endtask
  endclass

  // ==========================================================================
  // late_start: start times near 4(k + L0), misaligned ones, and the order
  // of the refusals
  // ==========================================================================
  class hce_cir_test_late_start extends hce_cir_host_test;
    function new(hce_cir_env env);
      super.new("late_start", env);
    endfunction

    task body();
      hce_cir_config   value;
      hce_cir_axi_item item;
      longint          x;
      longint          start_time;
      int              offset;
      int              offsets[$];
      int              accepted;

      // Start times from two clocks late to two clocks spare, then misaligned
      // ones and one in the far future
      offsets = '{-2, -1, 0, 1, 2};
      offsets.shuffle();
      offsets.push_back(0);
      offsets.push_back(-1);
      offsets.push_back(1);
      offsets.push_back(0);
      accepted = 0;
      foreach (offsets[pass]) begin
        value = short_config();
        cfg = value;
        env.axi.set_burst(1);
        configure(value, 0);
        settle();
        x = now() + 8;
        offset = offsets[pass];
        start_time = 4 * (x + HCE_CIR_LEAD + offset);
        if (pass >= 5 && pass < 8)
          start_time += $urandom_range(3, 1);
        if (pass == 8)
          start_time[63:32] = $urandom_range(32'hFFFF_FFFF, 1);
        void'(write(HCE_CIR_START_LO, start_time[31:0], 4'hF, x - 2));
        void'(write(HCE_CIR_START_HI, start_time[63:32], 4'hF, x - 1));
        item = start(HCE_CIR_START_AT_TIME, x);
        wait_item(item);
        $display("start at time %0d accepted at clock %0d (4(k + L0) = %0d): resp %0d", start_time,
                 item.accept_k, 4 * (item.accept_k + HCE_CIR_LEAD), item.resp);
        void'(read(HCE_CIR_STATUS));
        void'(read(HCE_CIR_STATE));
        if (item.expected_resp == HCE_CIR_OKAY) begin
          accepted++;
          if ($urandom_range(1) == 1) begin
            // A misaligned start while armed is refused as BUSY, not CONFIG
            write_start_time(start_time + 1);
            void'(start(HCE_CIR_START_AT_TIME));
          end
          if (pass < 8) begin
            finish_run(value, "start at time", pass < 2);
          end else begin
            // Armed for the far future until the abort
            clocks(200);
            void'(read(HCE_CIR_STATE));
            clocks(20);
          end
          void'(abort());
          clocks(4);
        end
        void'(write(HCE_CIR_STATUS, 32'h1F));
      end
      scoreboard.check(accepted > 0, "a start at time was accepted");
    endtask
  endclass

  // ==========================================================================
  // flags_irq: STATUS clears next to their events, the interrupt and an
  // abort in the clock of DONE
  // ==========================================================================
  class hce_cir_test_flags_irq extends hce_cir_host_test;
    function new(hce_cir_env env);
      super.new("flags_irq", env);
    endfunction

    task body();
      hce_cir_config   value;
      hce_cir_run_t    run;
      hce_cir_axi_item item;
      bit              okay;
      int              offset;
      int              offsets[$];
      int              trigger_offsets[$];

      // Clears and aborts one clock before DONE, in its clock and one after
      offsets = '{-1, 0, 1};
      offsets.shuffle();
      trigger_offsets = '{-1, 0, 1, -1, 0, 1};
      trigger_offsets.shuffle();
      for (int pass = 0; pass < 6; pass++) begin
        value = short_config();
        cfg = value;
        env.axi.set_burst(1);
        configure(value, 0);
        void'(write(HCE_CIR_IRQ_EN, 32'($urandom_range(31))));
        settle();
        start_wait(HCE_CIR_START_NOW, run, okay);
        run = model_run();
        offset = offsets[pass % 3];
        if (pass < 3) begin
          // W1C of DONE around the clock of DONE
          item = write(HCE_CIR_STATUS, 32'h1F, 4'hF, run.d + offset);
        end else begin
          // Abort in or next to the clock of DONE
          item = abort(run.d + offset);
        end
        void'(read(HCE_CIR_STATUS, run.d + offset));
        void'(read(HCE_CIR_STATE, run.d + offset));
        void'(read(HCE_CIR_RESULT, run.d + offset + 1));
        wait_item(item);
        $display("%s accepted at clock %0d, DONE at %0d", item.describe(), item.accept_k, run.d);
        clocks(10);
        void'(read(HCE_CIR_STATUS));
        void'(read(HCE_CIR_STATE));
        env.axi.set_random(1, 80);
        if (pass < 3)
          read_out(value.period());
        void'(write(HCE_CIR_STATUS, 32'h1F));

        // A trigger and a clear of TRIG in the clocks around it
        env.axi.set_burst(1);
        settle();
        offset = trigger_offsets[pass];
        void'(write(HCE_CIR_STATUS, 32'h10, 4'hF, now() + 10 + offset));
        pulse_trigger(now() + 9, 2);
        clocks(12);
        void'(read(HCE_CIR_STATUS));
        void'(read(HCE_CIR_TRIG_LO));
        clocks(10);
      end
    endtask
  endclass

  // ==========================================================================
  // status_clear: a W1C clear in the clock of each flag's event and next to
  // it, with irq held to what STATUS reads show on every clock
  // ==========================================================================
  class hce_cir_test_status_clear extends hce_cir_host_test;
    localparam int WINDOW_BEFORE = 8;
    localparam int WINDOW_AFTER  = 8;

    logic        irq_seen[longint];
    int          irq_delay;
    int unsigned compared;
    int unsigned planned;
    int unsigned cases;
    int unsigned hits[5][3];

    function new(hce_cir_env env);
      super.new("status_clear", env);
    endfunction

    function string flag_name(int flag);
      case (flag)
        HCE_CIR_FLAG_DONE:   return "DONE";
        HCE_CIR_FLAG_BUSY:   return "BUSY";
        HCE_CIR_FLAG_CONFIG: return "CONFIG";
        HCE_CIR_FLAG_LATE:   return "LATE";
        default:             return "TRIG";
      endcase
    endfunction

    // BUSY, CONFIG and LATE come from a refused start, and the slave takes
    // one write a clock, so no clear can share their clock
    function bit set_by_write(int flag);
      return flag == HCE_CIR_FLAG_BUSY || flag == HCE_CIR_FLAG_CONFIG || flag == HCE_CIR_FLAG_LATE;
    endfunction

    task watch_irq();
      forever begin
        @(env.stepped);
        if (env.timebase.active)
          irq_seen[now()] = env.vif.cb.irq;
      end
    endtask

    function void check_clock(hce_cir_axi_item item, longint k, string what);
      scoreboard.check(item.accepted && !item.abandoned && item.accept_k == k,
                       $sformatf("%s (%s) accepted at clock %0d, planned %0d", what, item.describe(),
                                 item.accept_k, k));
    endfunction

    // irq seen at E(j) against the level of clock j - 1 - D
    function int compare_irq(longint first, longint last, longint set_k, longint clear_k,
                             string what);
      int     count;
      bit     level;
      longint j;
      count = 0;
      for (longint y = first; y <= last; y++) begin
        level = y >= set_k && y < clear_k;
        j = y + 1 + irq_delay;
        if (!irq_seen.exists(j)) begin
          scoreboard.check(0, $sformatf("%s: irq not sampled at clock %0d", what, j));
          continue;
        end
        count++;
        scoreboard.check(irq_seen[j] === level,
                         $sformatf("%s: irq %b at clock %0d, level of clock %0d is %0d", what,
                                   irq_seen[j], j, y, level));
      end
      return count;
    endfunction

    function string irq_trace(longint first, longint last);
      string text;
      text = "";
      for (longint j = first; j <= last; j++)
        text = {text, irq_seen.exists(j) ? $sformatf("%b", irq_seen[j]) : "-"};
      return text;
    endfunction

    task prepare(bit [31:0] enable);
      hce_cir_axi_item item;
      env.axi.set_burst(1);
      void'(write(HCE_CIR_STATUS, 32'h1F));
      void'(write(HCE_CIR_IRQ_EN, enable));
      item = read(HCE_CIR_STATUS);
      wait_item(item);
      scoreboard.check(item.rdata == 0, $sformatf("STATUS 0x%02h after a full clear", item.rdata));
      clocks(2);
    endtask

    // ------------------------------------------------------------------------
    // irq delay
    // ------------------------------------------------------------------------
    // D is taken from an IRQ_EN write over a TRIG flag already set, so that
    // the clears below are judged with a delay they did not set themselves.
    task learn_delay();
      hce_cir_axi_item enable;
      longint          x;
      longint          rise;

      prepare(0);
      pulse_trigger(now() + 3, 2);
      clocks(6);
      x = now() + 6;
      enable = write(HCE_CIR_IRQ_EN, 32'(1 << HCE_CIR_FLAG_TRIG), 4'hF, x);
      wait_item(enable);
      check_clock(enable, x, "IRQ_EN write");
      until_clock(x + WINDOW_BEFORE + HCE_CIR_IRQ_DELAY_MAX + 2);

      rise = -1;
      for (longint j = x - 4; j <= x + HCE_CIR_IRQ_DELAY_MAX + 8; j++)
        if (rise < 0 && irq_seen.exists(j) && irq_seen[j] === 1'b1)
          rise = j;
      irq_delay = int'(rise - 1 - x);
      $display("irq delay: IRQ_EN write at clock %0d, irq from clock %0d: %s, D = %0d", x, x - 4,
               irq_trace(x - 4, x + HCE_CIR_IRQ_DELAY_MAX + 8), irq_delay);
      scoreboard.check(rise >= 0 && irq_delay >= HCE_CIR_IRQ_DELAY_MIN
                       && irq_delay <= HCE_CIR_IRQ_DELAY_MAX,
                       $sformatf("irq rises %0d clocks after the IRQ_EN write", rise - x));
      if (irq_delay < HCE_CIR_IRQ_DELAY_MIN || irq_delay > HCE_CIR_IRQ_DELAY_MAX)
        irq_delay = HCE_CIR_IRQ_DELAY_MIN;
      planned += 2 * WINDOW_BEFORE + 1;
      compared += compare_irq(x - WINDOW_BEFORE, x + WINDOW_BEFORE, x, x + WINDOW_BEFORE + 1,
                            "IRQ_EN write");
    endtask

    // ------------------------------------------------------------------------
    // One case
    // ------------------------------------------------------------------------
    // The flag's event is placed at clock x and its clear at x + offset.
    // STATUS is read at x - 1 to x + 2. A clear at x or later leaves the
    // flag visible to reads of clocks x to the clear's clock - 1, and
    // irq must follow that span alone.
    task clear_case(int flag, int offset);
      hce_cir_axi_item cause;
      hce_cir_axi_item clear;
      hce_cir_axi_item cleanup;
      hce_cir_axi_item reads[4];
      hce_cir_run_t    run;
      bit              okay;
      bit              visible;
      longint          x;
      longint          clear_k;
      longint          last;
      longint          start_k;
      int unsigned     checker_start;
      int              count;
      string           what;

      what = $sformatf("%s clear at offset %0d", flag_name(flag), offset);
      prepare(32'(1 << flag));
      cause = null;

      // Event
      case (flag)
        HCE_CIR_FLAG_DONE: begin
          start_wait(HCE_CIR_START_NOW, run, okay);
          run = model_run();
          scoreboard.check(okay && run.valid && run.d > now() + 8,
                           $sformatf("%s: run accepted, DONE at clock %0d", what, run.d));
          x = run.d;
        end
        HCE_CIR_FLAG_BUSY: begin
          cause = start(HCE_CIR_START_TRIGGER);
          wait_item(cause);
          scoreboard.check(cause.resp == 2'(HCE_CIR_OKAY), $sformatf("%s: trigger start armed", what));
          x = now() + 10;
        end
        HCE_CIR_FLAG_CONFIG: begin
          void'(write(HCE_CIR_SYMBOLS, 0));
          settle();
          x = now() + 10;
        end
        HCE_CIR_FLAG_LATE: begin
          x = now() + 16;
          write_start_time(4 * (x + HCE_CIR_LEAD) - 4);
        end
        default: begin
          x = now() + 10;
        end
      endcase
      start_k = now();
      checker_start = scoreboard.irq_compared;

      // Clear and refused start in clock order, then the reads
      if (offset < 0)
        clear = write(HCE_CIR_STATUS, 32'(1 << flag), 4'hF, x + offset);
      if (set_by_write(flag))
        cause = start((flag == HCE_CIR_FLAG_LATE) ? HCE_CIR_START_AT_TIME : HCE_CIR_START_NOW, x);
      if (offset >= 0)
        clear = write(HCE_CIR_STATUS, 32'(1 << flag), 4'hF, x + offset);
      foreach (reads[index])
        reads[index] = read(HCE_CIR_STATUS, x - 1 + index);
      if (flag == HCE_CIR_FLAG_TRIG)
        pulse_trigger(x - 1, 2);

      wait_item(clear);
      foreach (reads[index])
        wait_item(reads[index]);
      check_clock(clear, x + offset, what);
      foreach (reads[index])
        check_clock(reads[index], x - 1 + index, $sformatf("%s: STATUS read", what));
      if (set_by_write(flag)) begin
        wait_item(cause);
        check_clock(cause, x, $sformatf("%s: refused start", what));
        scoreboard.check(cause.resp == 2'(HCE_CIR_SLVERR),
                         $sformatf("%s: start answered %0d", what, cause.resp));
      end
      if (flag == HCE_CIR_FLAG_TRIG)
        scoreboard.check(env.trigger.last() == x - 1,
                         $sformatf("%s: trigger seen at clock %0d, planned %0d", what,
                                   env.trigger.last(), x - 1));

      // A clear before the event leaves the flag set, so a later one ends it
      clear_k = x + offset;
      if (offset < 0) begin
        clear_k = now() + 6;
        cleanup = write(HCE_CIR_STATUS, 32'(1 << flag), 4'hF, clear_k);
        wait_item(cleanup);
        check_clock(cleanup, clear_k, $sformatf("%s: later clear", what));
      end

      foreach (reads[index]) begin
        visible = x - 1 + index >= x && x - 1 + index < clear_k;
        scoreboard.check(reads[index].rdata == 32'(visible) << flag,
                         $sformatf("%s: STATUS 0x%02h read at clock %0d", what, reads[index].rdata,
                                   reads[index].accept_k));
      end

      // irq on every clock of the window
      last = ((clear_k > x) ? clear_k : x) + WINDOW_AFTER;
      until_clock(last + irq_delay + 2);
      count = compare_irq(x - WINDOW_BEFORE, last, x, clear_k, what);
      planned += last - x + WINDOW_BEFORE + 1;
      compared += count;
      scoreboard.check(scoreboard.irq_compared - checker_start == now() - start_k,
                       $sformatf("%s: irq checker compared %0d of %0d clocks", what,
                                 scoreboard.irq_compared - checker_start, now() - start_k));
      $display("%s: event at clock %0d, clear at %0d, STATUS reads %0d%0d%0d%0d, irq from clock %0d: %s",
               what, x, clear.accept_k, reads[0].rdata[flag], reads[1].rdata[flag],
               reads[2].rdata[flag], reads[3].rdata[flag], x + irq_delay,
               irq_trace(x + irq_delay, last + 1 + irq_delay));

      // Back to IDLE and the reset configuration
      case (flag)
        HCE_CIR_FLAG_BUSY:   void'(abort());
        HCE_CIR_FLAG_CONFIG: void'(write(HCE_CIR_SYMBOLS, 1));
        default: ;
      endcase
      settle();
      cases++;
      hits[flag][offset + 1]++;
    endtask

    // ------------------------------------------------------------------------
    // Body
    // ------------------------------------------------------------------------
    task body();
      int plan[$];
      int flag;
      int offset;

      fork
        watch_irq();
      join_none
      learn_delay();

      // Every flag at every offset twice, in a shuffled order
      for (int round = 0; round < 2; round++) begin
        plan.delete();
        for (flag = HCE_CIR_FLAG_DONE; flag <= HCE_CIR_FLAG_TRIG; flag++)
          for (offset = -1; offset <= 1; offset++)
            if (offset != 0 || !set_by_write(flag))
              plan.push_back(4 * flag + offset + 1);
        plan.shuffle();
        foreach (plan[index])
          clear_case(plan[index] / 4, plan[index] % 4 - 1);
      end

      for (flag = HCE_CIR_FLAG_DONE; flag <= HCE_CIR_FLAG_TRIG; flag++)
        for (offset = -1; offset <= 1; offset++)
          if (offset != 0 || !set_by_write(flag))
            scoreboard.check(hits[flag][offset + 1] == 2,
                             $sformatf("%s cleared at offset %0d in %0d cases", flag_name(flag),
                                       offset, hits[flag][offset + 1]));
      scoreboard.check(env.irq.candidates == 8'(1 << irq_delay),
                       $sformatf("irq checker delays%s against D = %0d", env.irq.delays(env.irq.candidates),
                                 irq_delay));
      $display("status_clear: %0d cases, irq compared on %0d of %0d planned clocks, D = %0d", cases,
               compared, planned, irq_delay);
      scoreboard.check(compared > 0 && compared == planned,
                       $sformatf("irq compared on %0d of %0d planned clocks", compared, planned));
    endtask
  endclass

  // ==========================================================================
  // host_latency: back to back requests, the read latency and the limit of
  // eight outstanding requests on each channel
  // ==========================================================================
  class hce_cir_test_host_latency extends hce_cir_host_test;
    function new(hce_cir_env env);
      super.new("host_latency", env);
    endfunction

    task body();
      hce_cir_config   value;
      hce_cir_run_t    run;
      hce_cir_axi_item reads[$];
      hce_cir_axi_item writes[$];
      int              gaps;
      int              slow;

      value = short_config();
      env.axi.set_random(0, 100);
      run_once(value, HCE_CIR_START_NOW, "run for the window", run);

      // Back to back with both ready lines high
      env.axi.set_burst(1);
      settle();
      for (int index = 0; index < 64; index++) begin
        reads.push_back(read((index % 2 == 0) ? 15'(HCE_CIR_WINDOW + 4 * index)
                             : (index % 4 == 1) ? HCE_CIR_COUNT_LO : HCE_CIR_IRQ_EN));
        writes.push_back(write(HCE_CIR_IRQ_EN, 32'(index % 32)));
      end
      foreach (reads[index])
        wait_item(reads[index]);
      foreach (writes[index])
        wait_item(writes[index]);
      gaps = 0;
      slow = 0;
      for (int index = 1; index < 64; index++) begin
        if (reads[index].accept_k != reads[index - 1].accept_k + 1
            || writes[index].accept_k != writes[index - 1].accept_k + 1)
          gaps++;
        if (reads[index].response_k - reads[index].accept_k != HCE_CIR_R_LATENCY_MIN)
          slow++;
      end
      $display("back to back: read latency %0d clocks to the handshake, B latency %0d",
               reads[1].response_k - reads[1].accept_k, writes[1].response_k - writes[1].accept_k);
      scoreboard.check(gaps == 0, $sformatf("requests accepted on every clock, %0d gaps", gaps));
      scoreboard.check(slow == 0, $sformatf("read data at E(k + 5), %0d reads later", slow));

      // Ready lines held low: eight requests of each kind are taken, then
      // the channel stops until the responses leave
      for (int pass = 0; pass < 2; pass++) begin
        reads.delete();
        writes.delete();
        env.axi.b_held = 1;
        env.axi.r_held = 1;
        for (int index = 0; index < 12; index++) begin
          reads.push_back(read(($urandom_range(1) == 1) ? HCE_CIR_ID : 15'(HCE_CIR_WINDOW + 4 * index)));
          writes.push_back(write(HCE_CIR_IRQ_EN, 32'($urandom_range(31))));
        end
        clocks(40);
        scoreboard.check(reads[7].accepted, "eight reads accepted with RREADY low");
        scoreboard.check(writes[7].accepted, "eight writes accepted with BREADY low");
        scoreboard.check(!reads[8].accepted && !writes[8].accepted,
                         "no ninth request accepted while eight are outstanding");
        env.axi.b_held = 0;
        env.axi.r_held = 0;
        env.axi.set_random(1, 60, 3);
        foreach (reads[index])
          wait_item(reads[index]);
        foreach (writes[index])
          wait_item(writes[index]);
        env.axi.set_burst(1);
      end
    endtask
  endclass

  // ==========================================================================
  // random_mix: starts in every mode, aborts, configuration writes, triggers,
  // flag clears and reads in a random order
  // ==========================================================================
  class hce_cir_test_random_mix extends hce_cir_host_test;
    function new(hce_cir_env env);
      super.new("random_mix", env);
    endfunction

    virtual function longint clock_limit();
      return 150000;
    endfunction

    task body();
      hce_cir_config   value;
      hce_cir_config   started;
      hce_cir_run_t    run;
      hce_cir_axi_item item;
      longint          read_done;
      int              choice;
      bit [14:0]       addrs[$];

      value = short_config();
      started = value;
      configure(value, 0);
      read_done = -1;
      for (int step = 0; step < 150; step++) begin
        random_host();
        choice = $urandom_range(99);
        if (choice < 15) begin
          // A start, valid or not, in any mode
          item = start(random_mode());
          wait_accepted(item);
          if (item.expected_resp == HCE_CIR_OKAY)
            started = value;
        end else if (choice < 22) begin
          void'(abort());
        end else if (choice < 35) begin
          // A new configuration, now and then out of range
          value = short_config();
          if ($urandom_range(4) == 0)
            value.search = value.search_limit() + $urandom_range(3, 1);
          configure(value, 0);
        end else if (choice < 42) begin
          value.start_time = 4 * (now() + $urandom_range(200)) + (($urandom_range(5) == 0) ? 2 : 0);
          write_start_time(value.start_time);
        end else if (choice < 52) begin
          pulse_trigger(now() + $urandom_range(6, 1), $urandom_range(3, 1));
        end else if (choice < 60) begin
          void'(write(HCE_CIR_STATUS, 32'($urandom_range(31))));
          void'(write(HCE_CIR_IRQ_EN, 32'($urandom_range(31))));
        end else if (choice < 75) begin
          value.registers(addrs);
          void'(read(addrs[$urandom_range(addrs.size() - 1)]));
          void'(read(HCE_CIR_STATE));
          void'(read(HCE_CIR_STATUS));
          void'(read(15'(HCE_CIR_WINDOW + 4 * $urandom_range(4095))));
        end else begin
          clocks($urandom_range(300, 20));
        end

        // A run that reached DONE is read out once
        run = model_run();
        if (run.valid && run.d >= 0 && now() > run.d && run.d != read_done) begin
          wait_writes();
          run = model_run();
          if (run.valid && run.d >= 0 && now() > run.d && run.d != read_done) begin
            read_done = run.d;
            read_out(started.period());
          end
        end
      end
    endtask
  endclass

  // ==========================================================================
  // Test selection
  // ==========================================================================
  function automatic hce_cir_test_base hce_cir_make_host_test(string name, hce_cir_env env);
    hce_cir_test_config_before_start config_before_start;
    hce_cir_test_start_busy          start_busy;
    hce_cir_test_config_during_run   config_during_run;
    hce_cir_test_registers           registers;
    hce_cir_test_reset_mid_run       reset_mid_run;
    hce_cir_test_trigger_window      trigger_window;
    hce_cir_test_late_start          late_start;
    hce_cir_test_flags_irq           flags_irq;
    hce_cir_test_status_clear        status_clear;
    hce_cir_test_host_latency        host_latency;
    hce_cir_test_random_mix          random_mix;
    case (name)
      "config_before_start": begin
        config_before_start = new(env);
        return config_before_start;
      end
      "start_busy": begin
        start_busy = new(env);
        return start_busy;
      end
      "config_during_run": begin
        config_during_run = new(env);
        return config_during_run;
      end
      "registers": begin
        registers = new(env);
        return registers;
      end
      "reset_mid_run": begin
        reset_mid_run = new(env);
        return reset_mid_run;
      end
      "trigger_window": begin
        trigger_window = new(env);
        return trigger_window;
      end
      "late_start": begin
        late_start = new(env);
        return late_start;
      end
      "flags_irq": begin
        flags_irq = new(env);
        return flags_irq;
      end
      "status_clear": begin
        status_clear = new(env);
        return status_clear;
      end
      "host_latency": begin
        host_latency = new(env);
        return host_latency;
      end
      "random_mix": begin
        random_mix = new(env);
        return random_mix;
      end
      default: return null;
    endcase
  endfunction

endpackage
