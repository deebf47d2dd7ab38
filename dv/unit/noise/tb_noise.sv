// ============================================================================
// tb_noise.sv  Bit-exact unit testbench of the noise source
// ============================================================================

module tb_noise;

  `include "hce_params.vh"
  `include "hce_noise_table.vh"

  // ==========================================================================
  // Run length and timing
  // ==========================================================================
  // verilog_format: off
  localparam int INSTANCES    = 2;
  localparam int VALUES       = 2 * HCE_LANES;
  localparam int RUN_VALUES   = 1 << 20;
  localparam int RUN_CLOCKS   = RUN_VALUES / VALUES;
  localparam int NOISE_LAG    = 36;            // noise of output clock m registered at E(m + 36)
  localparam int RESET_START  = 492;
  localparam int START_DELAY  = 495;
  localparam int CANCEL       = 513;
  localparam int MAG_MAX      = (1 << 23) - 1;
  localparam int WATCHDOG     = RUN_CLOCKS + 12000;
  // verilog_format: on

  // Levels: sigma = mantissa * 2^(exponent - 12) DAC LSB
  // verilog_format: off
  localparam logic [19:0] LEVEL_FLOOR = 20'h0_2000;   // 2.0
  localparam logic [19:0] LEVEL_MID   = 20'h4_6400;   // 100.0
  localparam logic [19:0] LEVEL_HIGH  = 20'hC_1800;   // 6144.0
  localparam logic [19:0] LEVEL_CLIP  = 20'hF_FFFF;   // saturates past 0.07 sigma
  // verilog_format: on

  // ==========================================================================
  // Reference model
  // ==========================================================================
  import "DPI-C" function void tb_noise_reset(
    input int instance_index,
    input int output_index,
    input int s0,
    input int s1,
    input int s2,
    input int s3
  );
  import "DPI-C" function int tb_noise_reseed(
    input int instance_index,
    input longint k,
    input int s0,
    input int s1,
    input int s2,
    input int s3
  );
  import "DPI-C" function int tb_noise_level(
    input int instance_index,
    input longint k,
    input int level
  );
  import "DPI-C" function void tb_noise_advance(
    input int instance_index,
    input longint clock
  );
  import "DPI-C" function int tb_noise_value(
    input int instance_index,
    input int slot
  );
  import "DPI-C" function longint tb_noise_index(
    input int instance_index,
    input longint clock
  );
  import "DPI-C" function int tb_noise_magnitude(input longint z);

  // ==========================================================================
  // Clock, reset and devices under test
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [19:0] level[INSTANCES];
  logic reseed[INSTANCES];
  logic [127:0] seed[INSTANCES];
  logic [HCE_LANES*HCE_NOISE_WIDTH-1:0] noise_i[INSTANCES];
  logic [HCE_LANES*HCE_NOISE_WIDTH-1:0] noise_q[INSTANCES];

  always #1 clk = ~clk;

  hce_noise #(
      .OUTPUT_INDEX(0)
  ) u_dut0 (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_noise_level (level[0]),
      .regs_noise_reseed(reseed[0]),
      .regs_seed        (seed[0]),
      .noise_i          (noise_i[0]),
      .noise_q          (noise_q[0])
  );

  hce_noise #(
      .OUTPUT_INDEX(1)
  ) u_dut1 (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_noise_level (level[1]),
      .regs_noise_reseed(reseed[1]),
      .regs_seed        (seed[1]),
      .noise_i          (noise_i[1]),
      .noise_q          (noise_q[1])
  );

  // ==========================================================================
  // Directed checks of the step and transform units
  // ==========================================================================
  // Results of probability 2^-31 and below (an MRG sum equal to the modulus,
  // U = 0) never occur in the random run, so these two units are also driven
  // directly.
  localparam longint MODULUS = 64'h7FFF_FFFF;
  localparam int MRG_DEPTH = 8;
  localparam int GAUSS_DEPTH = 9;
  localparam int UNIT_DEPTH = GAUSS_DEPTH;
  localparam int UNIT_VECTORS = 1200;

  logic [5*31-1:0] unit_history;
  logic [30:0] unit_value;
  logic [63:0] unit_lcg;
  logic [30:0] unit_mrg;
  logic [HCE_NOISE_G_WIDTH-1:0] unit_magnitude;
  logic unit_sign;

  hce_noise_mrg_step #(
      .COEF(HCE_NOISE_MRG_LEAP[0+:5*31])
  ) u_mrg_unit (
      .clk       (clk),
      .load      (1'b0),
      .load_value(31'd0),
      .history   (unit_history),
      .value     (unit_value)
  );

  hce_noise_gauss u_gauss_unit (
      .clk      (clk),
      .lcg      (unit_lcg),
      .mrg      (unit_mrg),
      .magnitude(unit_magnitude),
      .sign     (unit_sign)
  );

  function automatic longint mul_mod(input longint a, input longint b);
    return (a * b) % MODULUS;
  endfunction

  function automatic longint inverse_mod(input longint a);
    longint result = 1;
    longint base = a;
    longint power = MODULUS - 2;
    while (power != 0) begin
      if (power[0]) result = mul_mod(result, base);
      base  = mul_mod(base, base);
      power = power >> 1;
    end
    return result;
  endfunction

  function automatic longint coef(input int tap);
    return longint'(HCE_NOISE_MRG_LEAP[tap*31+:31]);
  endfunction

  // History whose sum is the residue target, tap 0 solved for
  function automatic logic [5*31-1:0] history_for(input longint target);
    logic [5*31-1:0] history;
    longint rest = 0;
    longint x;
    for (int tap = 1; tap < 5; tap++) begin
      x = longint'($urandom()) % MODULUS;
      history[tap*31+:31] = 31'(x);
      rest = (rest + mul_mod(coef(tap), x)) % MODULUS;
    end
    x = mul_mod((target - rest + MODULUS) % MODULUS, inverse_mod(coef(0)));
    history[0+:31] = 31'(x);
    return history;
  endfunction

  // U of every leading zero count, as a power of two, all ones below it,
  // random bits below it, or fully random
  function automatic logic [63:0] z_for(input int vector);
    logic [62:0] u;
    logic [62:0] noise_bits;
    int shift;
    shift = vector % 64;
    noise_bits = 63'({$urandom(), $urandom()});
    case ((vector / 64) % 4)
      0: u = (shift == 63) ? 63'd0 : (63'd1 << shift);
      1: u = (shift == 63) ? {63{1'b1}} : ((63'd1 << shift) - 63'd1);
      2: u = (shift == 63) ? 63'd0 : ((63'd1 << shift) | (noise_bits >> (63 - shift)));
      default: u = noise_bits;
    endcase
    return {1'($urandom()), u};
  endfunction

  task automatic unit_checks();
    logic [30:0] want_value[UNIT_VECTORS];
    logic [63:0] z_sent[UNIT_VECTORS];
    logic [63:0] z;
    longint target;
    int want_g;
    int carries = 0;
    int moduli = 0;
    int z_carries = 0;
    for (int vector = 0; vector < UNIT_VECTORS + UNIT_DEPTH; vector++) begin
      @(negedge clk);
      if (vector >= MRG_DEPTH && vector < UNIT_VECTORS + MRG_DEPTH) begin
        if (unit_value !== want_value[vector-MRG_DEPTH])
          $fatal(1, "MRG step: %h, expected %h", unit_value, want_value[vector-MRG_DEPTH]);
      end
      if (vector >= GAUSS_DEPTH) begin
        z = z_sent[vector-GAUSS_DEPTH];
        want_g = tb_noise_magnitude(z);
        if (unit_magnitude !== want_g || unit_sign !== z[63])
          $fatal(1, "transform of Z %h: G %0d, expected %0d", z, unit_magnitude, want_g);
      end
      if (vector < UNIT_VECTORS) begin
        case (vector % 4)
          0: target = 0;
          1: target = vector % 63;
          2: target = MODULUS - 1 - vector % 5;
          default: target = longint'($urandom()) % MODULUS;
        endcase
        unit_history = history_for(target);
        want_value[vector] = 31'(target);
        // Z is split into X and Y 2^32 at random, so the carry into the
        // upper half takes both values for every leading zero count
        z = z_for(vector);
        unit_mrg = 31'($urandom());
        unit_lcg = z - {1'b0, unit_mrg, 32'd0};
        z_sent[vector] = z;
      end
      if (u_mrg_unit.sum_s5[31]) carries++;
      if (u_gauss_unit.z_carry_s1) z_carries++;
      if (u_mrg_unit.wrap_zero_s6) moduli++;
    end
    if (carries == 0 || moduli == 0)
      $fatal(1, "MRG corners missed: %0d end-around carries, %0d at the modulus", carries, moduli);
    if (z_carries == 0) $fatal(1, "transform corner missed: no carry into the upper half of Z");
    $display("unit checks: %0d MRG sums (%0d end-around carries, %0d at the modulus)",
             UNIT_VECTORS, carries, moduli);
    $display("unit checks: %0d transforms (%0d with a carry into Z bit 48)", UNIT_VECTORS,
             z_carries);
  endtask

  // ==========================================================================
  // Clock count and checks
  // ==========================================================================
  // cycle is x from E(x) on. The outputs registered at E(x) belong to output
  // clock x - 36 and are compared half a clock later.
  longint cycle;
  int dump_file;
  longint dumped;
  longint compared;
  longint active_values;
  longint saturated;
  longint zero_before_start;
  longint starts_seen;
  longint last_index[INSTANCES];

  function automatic logic [127:0] reset_seed(input int instance_index);
    return (instance_index == 0) ? HCE_NOISE_SEED_RESET_0 : HCE_NOISE_SEED_RESET_1;
  endfunction

  function automatic int lane_value(input int instance_index, input int slot);
    logic [HCE_NOISE_WIDTH-1:0] word;
    if (slot % 2 == 0) word = noise_i[instance_index][(slot/2)*HCE_NOISE_WIDTH+:HCE_NOISE_WIDTH];
    else word = noise_q[instance_index][(slot/2)*HCE_NOISE_WIDTH+:HCE_NOISE_WIDTH];
    return $signed(word);
  endfunction

  task automatic check_outputs();
    longint clock;
    longint index;
    int got;
    int want;
    clock = cycle - NOISE_LAG;
    for (int inst = 0; inst < INSTANCES; inst++) begin
      if (clock < 0) begin
        if ({noise_i[inst], noise_q[inst]} !== '0)
          $fatal(1, "instance %0d cycle %0d: noise before output clock 0", inst, cycle);
        continue;
      end
      tb_noise_advance(inst, clock);
      index = tb_noise_index(inst, clock);
      if (index == 0) starts_seen++;
      for (int slot = 0; slot < VALUES; slot++) begin
        got  = lane_value(inst, slot);
        want = tb_noise_value(inst, slot);
        if (got !== want)
          $fatal(
              1,
              "instance %0d clock %0d slot %0d (index %0d): nu %0d, expected %0d",
              inst,
              clock,
              slot,
              index + slot,
              got,
              want
          );
        if (index < 0 && got != 0) $fatal(1, "noise before the first start");
        if (index < 0) zero_before_start++;
        if (index >= 0 && got != 0) active_values++;
        if (got == MAG_MAX || got == -MAG_MAX) saturated++;
        if (dump_file != 0 && inst == 0 && index >= 0 && dumped < RUN_VALUES) begin
          $fdisplay(dump_file, "%0d", got);
          dumped++;
        end
      end
      compared += VALUES;
      last_index[inst] = index;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) check_outputs();
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= -1;
    else cycle <= cycle + 1;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Inputs change half a clock after E(c), so they are first sampled at
  // E(c + 1) like the register unit outputs updated at E(c). A write that the
  // register unit accepted at clock k is therefore driven when cycle = k + 2.
  task automatic wait_cycle(input longint target);
    while (cycle < target) @(negedge clk);
  endtask

  task automatic write_level(input int inst, input logic [19:0] value);
    level[inst] = value;
    if (!tb_noise_level(inst, cycle - 2, value)) $fatal(1, "model level queue full");
  endtask

  // Reseed accepted at clock k = cycle - 2, one clock long
  task automatic do_reseed(input int inst, output longint k);
    reseed[inst] = 1'b1;
    k = cycle - 2;
    if (!tb_noise_reseed(
            inst, k, seed[inst][31:0], seed[inst][63:32], seed[inst][95:64], seed[inst][127:96]
        ))
      $fatal(1, "model restart queue full");
    @(negedge clk);
    reseed[inst] = 1'b0;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    for (int inst = 0; inst < INSTANCES; inst++) begin
      level[inst]  = '0;
      reseed[inst] = 1'b0;
      seed[inst]   = reset_seed(inst);
      tb_noise_reset(inst, inst, seed[inst][31:0], seed[inst][63:32], seed[inst][95:64],
                     seed[inst][127:96]);
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic run_until_clock(input longint clock);
    wait_cycle(clock + NOISE_LAG);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  longint k_first;
  longint k_second;

  initial begin
    string dump_name;
    logic [19:0] dump_level;
    logic [127:0] dump_seed;
    longint dump_start;
    logic [19:0] levels[5];

    // Reset is asserted as an edge before the first clock edge
    #0 rst_n = 1'b0;
    levels = '{LEVEL_FLOOR, LEVEL_MID, LEVEL_HIGH, LEVEL_CLIP, 20'h0};
    dump_file = 0;
    dumped = 0;
    compared = 0;
    active_values = 0;
    saturated = 0;
    zero_before_start = 0;
    starts_seen = 0;
    for (int inst = 0; inst < INSTANCES; inst++) begin
      level[inst]  = '0;
      reseed[inst] = 1'b0;
      seed[inst]   = reset_seed(inst);
    end

    // Dump mode: one level, 2^20 values of output 0 from reset, or from
    // +seed, whose reseed cancels the start from the reset seed
    if ($value$plusargs("dump=%s", dump_name)) begin
      if (!$value$plusargs("level=%h", dump_level)) $fatal(1, "+dump needs +level");
      dump_file = $fopen(dump_name, "w");
      if (dump_file == 0) $fatal(1, "cannot open %s", dump_name);
      apply_reset();
      wait_cycle(8);
      dump_start = RESET_START;
      if ($value$plusargs("seed=%h", dump_seed)) begin
        seed[0] = dump_seed;
        do_reseed(0, k_first);
        dump_start = k_first + START_DELAY;
      end
      write_level(0, dump_level);
      write_level(1, dump_level);
      run_until_clock(dump_start + RUN_CLOCKS + 1);
      $fclose(dump_file);
      if (dumped != RUN_VALUES) $fatal(1, "%0d values dumped, %0d due", dumped, RUN_VALUES);
      $display("TEST PASSED tb_noise dump: %0d values at level %h compared and written to %s",
               dumped, dump_level, dump_name);
      $finish;
    end

    unit_checks();

    // Long run from the reset seed, level changes only
    apply_reset();
    wait_cycle(8);
    write_level(0, LEVEL_MID);
    write_level(1, LEVEL_FLOOR);
    run_until_clock(RESET_START - 1);
    if (zero_before_start == 0) $fatal(1, "no output clock checked before the start");
    for (int step = 0; step < 40; step++) begin
      wait_cycle(cycle + RUN_CLOCKS / 40 - 4);
      write_level(step % 2, levels[$urandom_range(4)]);
      if (step % 7 == 3) write_level(1 - step % 2, 20'($urandom()));
    end
    run_until_clock(RESET_START + RUN_CLOCKS);
    if (last_index[0] < RUN_VALUES - VALUES)
      $fatal(1, "long run reached index %0d only", last_index[0]);

    // Reseed in mid-stream, with seed fields that reduce to zero and Y(-3) = 3
    write_level(0, LEVEL_HIGH);
    seed[0] = {32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0123_4567, 32'h89AB_CDEF};
    seed[1] = {32'h8000_0000, 32'h7FFF_FFFF, 32'h0000_0000, 32'h0000_0001};
    @(negedge clk);
    do_reseed(0, k_first);
    do_reseed(1, k_second);
    // Accepted after the reseed, so not used by it
    seed[0] = 128'h1;
    run_until_clock(k_first + START_DELAY + 600);

    // A reseed at k + 513 replaces the one at k
    seed[0] = 128'hDEAD_BEEF_0000_0001_CAFE_F00D_1234_5678;
    @(negedge clk);
    do_reseed(0, k_first);
    seed[0] = 128'h5555_5555_AAAA_AAAA_3333_3333_CCCC_CCCC;
    wait_cycle(k_first + CANCEL + 2);
    do_reseed(0, k_second);
    if (k_second != k_first + CANCEL) $fatal(1, "cancel case at k + %0d", k_second - k_first);
    run_until_clock(k_second + START_DELAY + 200);

    // At k + 514 both take effect
    do_reseed(0, k_first);
    seed[0] = 128'h0F0F_0F0F_F0F0_F0F0_0000_0000_0000_0000;
    wait_cycle(k_first + CANCEL + 3);
    do_reseed(0, k_second);
    if (k_second != k_first + CANCEL + 1) $fatal(1, "keep case at k + %0d", k_second - k_first);
    run_until_clock(k_second + START_DELAY + 200);

    // Back-to-back reseeds, then a seed write without a reseed
    do_reseed(1, k_first);
    do_reseed(1, k_second);
    seed[1] = 128'h7;
    run_until_clock(k_second + START_DELAY + 200);

    // Reset in mid-run restarts from the reset seeds
    apply_reset();
    wait_cycle(20);
    write_level(0, LEVEL_CLIP);
    write_level(1, LEVEL_MID);
    run_until_clock(RESET_START + 300);

    if (saturated == 0) $fatal(1, "no saturated value seen");
    if (starts_seen < 10) $fatal(1, "%0d sequence starts seen", starts_seen);
    $display("TEST PASSED tb_noise: %0d values compared, %0d nonzero, %0d saturated, %0d starts",
             compared, active_values, saturated, starts_seen);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d clocks", WATCHDOG);
  end

endmodule
