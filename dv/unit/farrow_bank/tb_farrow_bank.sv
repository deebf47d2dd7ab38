// ============================================================================
// tb_farrow_bank.sv  Self-checking unit testbench of the Farrow bank
// ============================================================================

module tb_farrow_bank;

  `include "hce_params.vh"
  `include "hce_farrow_coef.vh"

  // ==========================================================================
  // Sizes and run length
  // ==========================================================================
  // verilog_format: off
  localparam int LANES       = HCE_TAPS * HCE_LANES;
  localparam int ELEMENT     = 2 * HCE_INTERP_WIDTH;
  localparam int BLOCK       = HCE_BLOCK_WIDTH;
  localparam int OFFSET_MAX  = HCE_BLOCK_SAMPLES - FARROW_TAPS;
  localparam int LATENCY     = HCE_LAT_FARROW;
  localparam int RING        = 64;
  localparam int CYCLES      = 4000;
  localparam int WATCHDOG    = CYCLES + LATENCY + 200;
  localparam int FULL_POS    = (1 << (HCE_ADC_WIDTH - 1)) - 1;
  localparam int FULL_NEG    = -(1 << (HCE_ADC_WIDTH - 1));
  localparam int Y_MAX       = (1 << (HCE_INTERP_WIDTH - 1)) - 1;
  localparam int Y_MIN       = -(1 << (HCE_INTERP_WIDTH - 1));
  localparam int MU_SPECIALS = 5;
  // verilog_format: on

  // Block fill modes
  // verilog_format: off
  localparam int FILL_RANDOM  = 0;
  localparam int FILL_FULL    = 1;
  localparam int FILL_WORST   = 2;
  localparam int FILL_ORDER   = 3;
  localparam int FILL_POS     = 4;
  localparam int FILL_NEG     = 5;
  localparam int FILL_MODES   = 6;
  // verilog_format: on

  // ==========================================================================
  // Reference model
  // ==========================================================================
  import "DPI-C" function int tb_farrow_taps();
  import "DPI-C" function int tb_farrow_order();
  import "DPI-C" function int tb_farrow_frac();
  import "DPI-C" function int tb_farrow_guard();
  import "DPI-C" function int tb_farrow_coef(
    input int order,
    input int tap
  );
  import "DPI-C" function void tb_farrow_set(
    input int index,
    input int sample
  );
  import "DPI-C" function longint tb_farrow_interp(input int mu);
  import "DPI-C" function int tb_farrow_sign(
    input int mu,
    input int index
  );

  // ==========================================================================
  // Clock, reset and device under test
  // ==========================================================================
  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b0;
  logic [            HCE_TAPS*BLOCK-1:0] mem_block;
  logic [            HCE_TAPS*BLOCK-1:0] mem_block_prev;
  logic [                     LANES-1:0] tc_sel;
  logic [LANES*HCE_OFFSET_SEL_WIDTH-1:0] tc_offset;
  logic [        LANES*HCE_MU_WIDTH-1:0] tc_mu;
  logic [             LANES*ELEMENT-1:0] fb_y;

  always #1 clk = ~clk;

  hce_farrow_bank u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .mem_block     (mem_block),
      .mem_block_prev(mem_block_prev),
      .tc_sel        (tc_sel),
      .tc_offset     (tc_offset),
      .tc_mu         (tc_mu),
      .fb_y          (fb_y)
  );

  // ==========================================================================
  // Expected outputs and coverage
  // ==========================================================================
  logic [LANES*ELEMENT-1:0] expected[RING];
  int hit_offset_low[LANES];
  int hit_offset_high[LANES];
  int hit_sel[LANES][2];
  int hit_mu[LANES][MU_SPECIALS];
  int hit_worst[LANES][2];
  int hit_order[LANES];
  int checked;
  longint peak;

  // The select of each clock is drawn and driven a clock ahead of its blocks
  logic [LANES-1:0] sel_ahead;

  int mu_special[MU_SPECIALS] = '{0, 1, 32767, 32768, 65535};

  // Full-scale sample of the given sign
  function automatic int full_scale(input int sign);
    return (sign > 0) ? FULL_POS : FULL_NEG;
  endfunction

  function automatic int random_sample();
    return $signed(HCE_ADC_WIDTH'($urandom()));
  endfunction

  // Sample of one component at a block position
  function automatic int block_sample(input logic [BLOCK-1:0] block, input int position,
                                      input int component);
    logic [HCE_SAMPLE_WIDTH-1:0] sample;
    sample = block[position*HCE_SAMPLE_WIDTH+:HCE_SAMPLE_WIDTH];
    if (component == 0) return $signed(sample[HCE_ADC_WIDTH-1:0]);
    return $signed(sample[HCE_SAMPLE_WIDTH-1:HCE_ADC_WIDTH]);
  endfunction

  function automatic void put_sample(inout logic [BLOCK-1:0] block, input int position,
                                     input int sample_i, input int sample_q);
    block[position*HCE_SAMPLE_WIDTH+:HCE_SAMPLE_WIDTH] = {
      HCE_ADC_WIDTH'(sample_q), HCE_ADC_WIDTH'(sample_i)
    };
  endfunction

  function automatic int random_sign();
    return ($urandom_range(1) == 1) ? 1 : -1;
  endfunction

  function automatic void fill_block(output logic [BLOCK-1:0] block, input int mode);
    int sample_i;
    int sample_q;
    for (int position = 0; position < HCE_BLOCK_SAMPLES; position++) begin
      case (mode)
        FILL_POS: begin
          sample_i = FULL_POS;
          sample_q = FULL_POS;
        end
        FILL_NEG: begin
          sample_i = FULL_NEG;
          sample_q = FULL_NEG;
        end
        FILL_FULL, FILL_WORST, FILL_ORDER: begin
          sample_i = full_scale(random_sign());
          sample_q = full_scale(random_sign());
        end
        default: begin
          sample_i = random_sample();
          sample_q = random_sample();
        end
      endcase
      put_sample(block, position, sample_i, sample_q);
    end
  endfunction

  // Model output of one component of one lane
  function automatic int model_component(input logic [BLOCK-1:0] block, input int offset,
                                         input int mu, input int component);
    longint result;
    for (int index = 0; index < FARROW_TAPS; index++) begin
      tb_farrow_set(index, block_sample(block, offset + FARROW_TAPS - 1 - index, component));
    end
    result = tb_farrow_interp(mu);
    if (result > Y_MAX || result < Y_MIN) begin
      $fatal(1, "model output %0d does not fit %0d bits (offset %0d, mu %0d)", result,
             HCE_INTERP_WIDTH, offset, mu);
    end
    if (result > peak) peak = result;
    if (-result > peak) peak = -result;
    return int'(result);
  endfunction

  // ==========================================================================
  // One clock of stimulus, driven as the upstream registers would
  // ==========================================================================
  task automatic drive_cycle(input int cycle);
    logic [BLOCK-1:0] block[2];
    logic [LANES*ELEMENT-1:0] outputs;
    logic [HCE_TAPS*BLOCK-1:0] next_block;
    logic [HCE_TAPS*BLOCK-1:0] next_block_prev;
    logic [LANES-1:0] next_sel;
    logic [LANES*HCE_OFFSET_SEL_WIDTH-1:0] next_offset;
    logic [LANES*HCE_MU_WIDTH-1:0] next_mu;
    int sel[HCE_LANES];
    int offset[HCE_LANES];
    int mu[HCE_LANES];
    int mode[2];
    int focus;
    int polarity;
    int order;
    int index;
    int pick;
    int sign;
    int position;

    for (int tap = 0; tap < HCE_TAPS; tap++) begin
      // Controls per lane
      for (int lane = 0; lane < HCE_LANES; lane++) begin
        index = tap * HCE_LANES + lane;
        sel[lane] = int'(sel_ahead[index]);
        pick = $urandom_range(3);
        case (pick)
          0: offset[lane] = 0;
          1: offset[lane] = OFFSET_MAX;
          default: offset[lane] = $urandom_range(OFFSET_MAX);
        endcase
        if ($urandom_range(1) == 1) begin
          pick = $urandom_range(MU_SPECIALS - 1);
          mu[lane] = mu_special[pick];
          hit_mu[index][pick]++;
        end else begin
          mu[lane] = $urandom_range(65535);
        end
        hit_sel[index][sel[lane]]++;
        if (offset[lane] == 0) hit_offset_low[index]++;
        if (offset[lane] == OFFSET_MAX) hit_offset_high[index]++;
      end

      // Blocks, one with a worst-case window for a focus lane
      mode[0] = $urandom_range(FILL_MODES - 1);
      mode[1] = $urandom_range(FILL_MODES - 1);
      fill_block(block[0], mode[0]);
      fill_block(block[1], mode[1]);
      focus = $urandom_range(HCE_LANES - 1);
      polarity = random_sign();
      order = $urandom_range(FARROW_ORDER);
      if (mode[sel[focus]] == FILL_WORST || mode[sel[focus]] == FILL_ORDER) begin
        for (int tap_index = 0; tap_index < FARROW_TAPS; tap_index++) begin
          if (mode[sel[focus]] == FILL_WORST) begin
            sign = polarity * tb_farrow_sign(mu[focus], tap_index);
          end else begin
            sign = polarity * ((tb_farrow_coef(order, tap_index) < 0) ? -1 : 1);
          end
          position = offset[focus] + FARROW_TAPS - 1 - tap_index;
          put_sample(block[sel[focus]], position, full_scale(sign), full_scale(-sign));
        end
        index = tap * HCE_LANES + focus;
        pick  = (polarity > 0) ? 1 : 0;
        if (mode[sel[focus]] == FILL_WORST) hit_worst[index][pick]++;
        else hit_order[index]++;
      end

      // Assemble and predict
      next_block[tap*BLOCK+:BLOCK]      = block[0];
      next_block_prev[tap*BLOCK+:BLOCK] = block[1];
      for (int lane = 0; lane < HCE_LANES; lane++) begin
        index = tap * HCE_LANES + lane;
        next_sel[index] = 1'($urandom_range(1));
        next_offset[index*HCE_OFFSET_SEL_WIDTH+:HCE_OFFSET_SEL_WIDTH] =
            HCE_OFFSET_SEL_WIDTH'(offset[lane]);
        next_mu[index*HCE_MU_WIDTH+:HCE_MU_WIDTH] = HCE_MU_WIDTH'(mu[lane]);
        outputs[index*ELEMENT+:ELEMENT] = {
          HCE_INTERP_WIDTH'(model_component(block[sel[lane]], offset[lane], mu[lane], 1)),
          HCE_INTERP_WIDTH'(model_component(block[sel[lane]], offset[lane], mu[lane], 0))
        };
      end
    end

    // Whole buses are driven at once, because Verilator 5.052 keeps only the
    // last nonblocking part-select write of a loop in a timed process.
    mem_block      <= next_block;
    mem_block_prev <= next_block_prev;
    tc_sel         <= next_sel;
    tc_offset      <= next_offset;
    tc_mu          <= next_mu;
    sel_ahead = next_sel;
    expected[cycle%RING] = outputs;
  endtask

  // ==========================================================================
  // Output check of the clock whose inputs were driven at edge cycle
  // ==========================================================================
  task automatic check_cycle(input int cycle);
    logic [LANES*ELEMENT-1:0] want;
    logic [ELEMENT-1:0] got;
    want = expected[cycle%RING];
    for (int index = 0; index < LANES; index++) begin
      got = fb_y[index*ELEMENT+:ELEMENT];
      if (got !== want[index*ELEMENT+:ELEMENT]) begin
        $fatal(1, "cycle %0d tap %0d lane %0d: fb_y %h, expected %h", cycle, index / HCE_LANES,
               index % HCE_LANES, got, want[index*ELEMENT+:ELEMENT]);
      end
      checked++;
    end
  endtask

  // ==========================================================================
  // Coverage holes end the test
  // ==========================================================================
  task automatic check_coverage();
    for (int index = 0; index < LANES; index++) begin
      if (hit_offset_low[index] == 0 || hit_offset_high[index] == 0) begin
        $fatal(1, "lane %0d missed an offset bound", index);
      end
      if (hit_sel[index][0] == 0 || hit_sel[index][1] == 0) begin
        $fatal(1, "lane %0d missed a block select", index);
      end
      for (int pick = 0; pick < MU_SPECIALS; pick++) begin
        if (hit_mu[index][pick] == 0) $fatal(1, "lane %0d missed mu %0d", index, mu_special[pick]);
      end
      if (hit_worst[index][0] == 0 || hit_worst[index][1] == 0 || hit_order[index] == 0) begin
        $fatal(1, "lane %0d missed a full-scale window", index);
      end
    end
  endtask

  // ==========================================================================
  // Table agreement between the include and the C header
  // ==========================================================================
  task automatic check_table();
    if (tb_farrow_taps() != FARROW_TAPS || tb_farrow_order() != FARROW_ORDER ||
        tb_farrow_frac() != FARROW_COEF_FRAC || tb_farrow_guard() != FARROW_GUARD_FRAC) begin
      $fatal(1, "C table W %0d M %0d CFB %0d differs from the include", tb_farrow_taps(),
             tb_farrow_order(), tb_farrow_frac());
    end
    for (int order = 0; order <= FARROW_ORDER; order++) begin
      for (int tap = 0; tap < FARROW_TAPS; tap++) begin
        int coef_rtl;
        int base;
        base = (order * FARROW_TAPS + tap) * FARROW_COEF_WIDTH;
        coef_rtl = $signed(FARROW_COEF[base+:FARROW_COEF_WIDTH]);
        if (coef_rtl != tb_farrow_coef(order, tap)) begin
          $fatal(1, "coefficient (%0d, %0d) is %0d in the include, %0d in the C table", order, tap,
                 coef_rtl, tb_farrow_coef(order, tap));
        end
      end
    end
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================
  initial begin
    int edge_count;
    checked = 0;
    peak = 0;
    check_table();
    mem_block = '0;
    mem_block_prev = '0;
    tc_sel = '0;
    tc_offset = '0;
    tc_mu = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int index = 0; index < LANES; index++) sel_ahead[index] = 1'($urandom_range(1));
    tc_sel <= sel_ahead;

    edge_count = 0;
    while (edge_count < CYCLES + LATENCY) begin
      @(posedge clk);
      if (edge_count < CYCLES) drive_cycle(edge_count);
      @(negedge clk);
      if (edge_count >= LATENCY) check_cycle(edge_count - LATENCY);
      edge_count++;
    end

    check_coverage();
    if (checked != CYCLES * LANES) begin
      $fatal(1, "%0d lane outputs checked, %0d due", checked, CYCLES * LANES);
    end
    $display("TEST PASSED tb_farrow_bank: %0d clocks, %0d lane outputs, peak |y| %0d of %0d",
             CYCLES, checked, peak, Y_MAX);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d clocks", WATCHDOG);
  end

endmodule
