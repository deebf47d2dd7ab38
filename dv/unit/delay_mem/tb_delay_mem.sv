// ============================================================================
// tb_delay_mem.sv  Unit testbench of the delay memory
// ============================================================================

module tb_delay_mem;

  `include "hce_params.vh"

  // --------------------------------------------------------------------------
  // Run lengths and limits
  // --------------------------------------------------------------------------
  localparam int CLOCK_HALF = 1111;
  localparam int WINDOW = 16;
  localparam int DELAY_MAX = 8199;
  localparam int HISTORY_SAMPLES = 8216;
  localparam int WINDOW_AHEAD = 14;
  localparam int HISTORY_ROWS = HISTORY_SAMPLES / HCE_ROW_SAMPLES;
  localparam int ROW_SAMPLE_BITS = 3;
  localparam int HEAD_BACK_ROWS = 3;
  localparam int BOUNDARY_SPAN = 10;
  localparam int REQUEST_STAGE = HCE_LAT_ROW;
  localparam int BLOCK_STAGE = HCE_LAT_ROW + HCE_LAT_MEM;
  localparam int ROWS = 1 << HCE_ROW_ADDR_WIDTH;
  localparam int FIRST_RUN_MIN = 300;
  localparam int FIRST_RUN_MAX = 700;
  localparam int SECOND_RUN_MIN = 4500;
  localparam int SECOND_RUN_MAX = 5500;
  localparam int LONG_RUN = 2 * ROWS + 1500;
  localparam int RAM_CLOCKS = 3000;
  localparam int HISTORY_MAX = HCE_LANES * (LONG_RUN + 64);
  localparam int WATCHDOG_CLOCKS = FIRST_RUN_MAX + SECOND_RUN_MAX + LONG_RUN + 200;
  localparam int LOG_DEPTH = 64;
  localparam int SAMPLE_WIDTH = HCE_SAMPLE_WIDTH;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------
  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic                                   rst_sync_n;
  logic [          HCE_ADC_BUS_WIDTH-1:0] adc_i;
  logic [          HCE_ADC_BUS_WIDTH-1:0] adc_q;
  logic [HCE_TAPS*HCE_ROW_ADDR_WIDTH-1:0] tc_row;
  logic [   HCE_TAPS*HCE_BLOCK_WIDTH-1:0] mem_block;
  logic [   HCE_TAPS*HCE_BLOCK_WIDTH-1:0] mem_block_prev;

  always #CLOCK_HALF clk = ~clk;

  hce_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  hce_delay_mem dut (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .adc_i         (adc_i),
      .adc_q         (adc_q),
      .tc_row        (tc_row),
      .mem_block     (mem_block),
      .mem_block_prev(mem_block_prev)
  );

  // --------------------------------------------------------------------------
  // Row requests of one tap
  // --------------------------------------------------------------------------
  typedef enum int {
    OLDEST,
    NEWEST,
    MAX_DELAY,
    BOUNDARY,
    UNIFORM,
    SWEEP
  } mode_e;

  // Only the mode goes to the solver. The hold, start delay and rate are
  // drawn in post_randomize, because Verilator hands each randomize() call
  // to an external solver and a run draws about three thousand segments.
  class tap_stim;
    rand mode_e  mode;
    int unsigned hold;
    int          delay;
    int          rate;
    int          delay_fine;

    constraint c_mode {
      mode dist {
        OLDEST    := 2,
        NEWEST    := 2,
        MAX_DELAY := 2,
        BOUNDARY  := 3,
        UNIFORM   := 4,
        SWEEP     := 3
      };
    }

    function void post_randomize();
      hold = $urandom_range(1, 300);
      delay = $urandom_range(0, DELAY_MAX);
      rate = int'($urandom_range(0, 8192)) - 4096;
      delay_fine = delay <<< 8;
    endfunction

    // Absolute first row of the block for output clock m. Sweep delays are
    // in 1/256 samples and bounce between zero and the longest delay.
    function int next_row(int m);
      int oldest;
      int newest;
      int row;
      oldest = (m >>> 1) - HISTORY_ROWS;
      newest = (HCE_LANES * m + WINDOW_AHEAD) >>> ROW_SAMPLE_BITS;
      case (mode)
        OLDEST: row = oldest;
        NEWEST: row = newest;
        MAX_DELAY: row = (HCE_LANES * m - DELAY_MAX - WINDOW / 2) >>> ROW_SAMPLE_BITS;
        BOUNDARY:
        row = (m >>> 1) - HEAD_BACK_ROWS - BOUNDARY_SPAN + 1 +
            int'($urandom_range(0, BOUNDARY_SPAN));
        UNIFORM: row = oldest + int'($urandom_range(0, newest - oldest));
        default: begin
          delay_fine += rate;
          if (delay_fine < 0) begin
            delay_fine = -delay_fine;
            rate = -rate;
          end else if (delay_fine > (DELAY_MAX <<< 8)) begin
            delay_fine = 2 * (DELAY_MAX <<< 8) - delay_fine;
            rate = -rate;
          end
          row = (HCE_LANES * m - (delay_fine >>> 8) - WINDOW / 2) >>> ROW_SAMPLE_BITS;
        end
      endcase
      if (row < oldest) row = oldest;
      if (row > newest) row = newest;
      return row;
    endfunction
  endclass

  tap_stim                                stim       [   HCE_TAPS];

  // --------------------------------------------------------------------------
  // Reference history and request log
  // --------------------------------------------------------------------------
  logic    [            SAMPLE_WIDTH-1:0] history    [HISTORY_MAX];
  int                                     edge_index;
  int                                     request_abs[  LOG_DEPTH] [HCE_TAPS];
  int                                     request_m  [  LOG_DEPTH];
  logic    [HCE_TAPS*HCE_BLOCK_WIDTH-1:0] block_seen [  LOG_DEPTH];

  // edge_index is x after E(x), and -1 in reset.
  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      edge_index <= -1;
    end else begin
      edge_index <= edge_index + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Coverage of the checks
  // --------------------------------------------------------------------------
  longint checked_samples;
  longint checked_zero;
  longint checked_head;
  longint checked_stage;
  longint checked_ring;
  longint checked_ring_oldest;
  longint checked_row_wrap;
  longint checked_prev;
  longint mode_count[mode_e];

  // --------------------------------------------------------------------------
  // Stimulus and comparison, half a clock after each edge
  // --------------------------------------------------------------------------
  function automatic int log_slot(int m);
    return m & (LOG_DEPTH - 1);
  endfunction

  task automatic check_block(int m);
    int slot;
    int head_row;
    slot = log_slot(m);
    if (request_m[slot] != m) begin
      $fatal(1, "request log holds clock %0d, expected %0d", request_m[slot], m);
    end
    head_row = (m >>> 1) - HEAD_BACK_ROWS;
    for (int tap = 0; tap < HCE_TAPS; tap++) begin
      int first_row;
      first_row = request_abs[slot][tap];
      for (int position = 0; position < HCE_BLOCK_SAMPLES; position++) begin
        longint                    sample;
        logic   [SAMPLE_WIDTH-1:0] expected;
        logic   [SAMPLE_WIDTH-1:0] seen;
        int                        offset;
        sample = longint'(first_row) * HCE_ROW_SAMPLES + position;
        if ((sample < HCE_LANES * longint'(m) - HISTORY_SAMPLES) ||
            (sample > HCE_LANES * longint'(m) + WINDOW_AHEAD)) begin
          continue;
        end
        expected = (sample < 0) ? '0 : history[sample];
        seen = mem_block[(tap*HCE_BLOCK_SAMPLES+position)*SAMPLE_WIDTH+:SAMPLE_WIDTH];
        if (seen !== expected) begin
          $fatal(1, "clock %0d tap %0d row %0d position %0d (sample %0d): got %h, expected %h", m,
                 tap, first_row, position, sample, seen, expected);
        end
        checked_samples++;
        offset = first_row + position / HCE_ROW_SAMPLES - head_row;
        if (sample < 0) checked_zero++;
        else if (offset >= 0) checked_head++;
        else if ((offset == -1) && ((m & 1) == 0)) checked_stage++;
        else checked_ring++;
        if ((sample >= 0) && (offset == -HISTORY_ROWS + HEAD_BACK_ROWS)) checked_ring_oldest++;
        if (first_row >= ROWS) checked_row_wrap++;
      end
    end
  endtask

  always @(negedge clk) begin
    int x;
    int m;
    x = edge_index;

    // Output blocks registered at E(x)
    m = x - BLOCK_STAGE;
    if ((x >= 0) && (m >= -REQUEST_STAGE - 1)) begin
      check_block(m);
      if (m >= -REQUEST_STAGE) begin
        if (mem_block_prev !== block_seen[log_slot(m-1)]) begin
          $fatal(1, "clock %0d: previous block differs from the block of clock %0d", m, m - 1);
        end
        checked_prev++;
      end
      block_seen[log_slot(m)] = mem_block;
    end

    // ADC word x + 1
    for (int lane = 0; lane < HCE_LANES; lane++) begin
      logic [HCE_ADC_WIDTH-1:0] value_i;
      logic [HCE_ADC_WIDTH-1:0] value_q;
      value_i = HCE_ADC_WIDTH'($urandom);
      value_q = HCE_ADC_WIDTH'($urandom);
      adc_i[lane*HCE_ADC_WIDTH+:HCE_ADC_WIDTH] = value_i;
      adc_q[lane*HCE_ADC_WIDTH+:HCE_ADC_WIDTH] = value_q;
      history[HCE_LANES*(x+1)+lane] = {value_q, value_i};
    end

    // Row requests of output clock x - 6, taken at E(x + 1)
    m = x - REQUEST_STAGE;
    request_m[log_slot(m)] = m;
    for (int tap = 0; tap < HCE_TAPS; tap++) begin
      int row;
      if (stim[tap].hold == 0) begin
        if (!stim[tap].randomize()) $fatal(1, "tap stimulus cannot be drawn");
        mode_count[stim[tap].mode]++;
      end
      stim[tap].hold--;
      row = stim[tap].next_row(m);
      request_abs[log_slot(m)][tap] = row;
      tc_row[tap*HCE_ROW_ADDR_WIDTH+:HCE_ROW_ADDR_WIDTH] = HCE_ROW_ADDR_WIDTH'(row);
    end
  end

  // --------------------------------------------------------------------------
  // RAM wrapper shapes: macro tile, tile grid and flops
  // --------------------------------------------------------------------------
  localparam int TILE_DEPTH = 128;
  localparam int TILE_WIDTH = 64;
  localparam int GRID_DEPTH = 384;
  localparam int GRID_WIDTH = 128;
  localparam int FLOP_DEPTH = 32;
  localparam int FLOP_WIDTH = 16;

  logic                          tile_wr_en;
  logic [$clog2(TILE_DEPTH)-1:0] tile_wr_addr;
  logic [        TILE_WIDTH-1:0] tile_wr_data;
  logic                          tile_rd_en;
  logic [$clog2(TILE_DEPTH)-1:0] tile_rd_addr;
  logic [        TILE_WIDTH-1:0] tile_rd_data;
  logic                          grid_wr_en;
  logic [$clog2(GRID_DEPTH)-1:0] grid_wr_addr;
  logic [        GRID_WIDTH-1:0] grid_wr_data;
  logic                          grid_rd_en;
  logic [$clog2(GRID_DEPTH)-1:0] grid_rd_addr;
  logic [        GRID_WIDTH-1:0] grid_rd_data;
  logic                          flop_wr_en;
  logic [$clog2(FLOP_DEPTH)-1:0] flop_wr_addr;
  logic [        FLOP_WIDTH-1:0] flop_wr_data;
  logic                          flop_rd_en;
  logic [$clog2(FLOP_DEPTH)-1:0] flop_rd_addr;
  logic [        FLOP_WIDTH-1:0] flop_rd_data;

  hce_ram_1r1w #(
      .DEPTH(TILE_DEPTH),
      .WIDTH(TILE_WIDTH)
  ) u_ram_tile (
      .clk    (clk),
      .wr_en  (tile_wr_en),
      .wr_addr(tile_wr_addr),
      .wr_data(tile_wr_data),
      .rd_en  (tile_rd_en),
      .rd_addr(tile_rd_addr),
      .rd_data(tile_rd_data)
  );

  hce_ram_1r1w #(
      .DEPTH(GRID_DEPTH),
      .WIDTH(GRID_WIDTH)
  ) u_ram_grid (
      .clk    (clk),
      .wr_en  (grid_wr_en),
      .wr_addr(grid_wr_addr),
      .wr_data(grid_wr_data),
      .rd_en  (grid_rd_en),
      .rd_addr(grid_rd_addr),
      .rd_data(grid_rd_data)
  );

  hce_ram_1r1w #(
      .DEPTH(FLOP_DEPTH),
      .WIDTH(FLOP_WIDTH)
  ) u_ram_flops (
      .clk    (clk),
      .wr_en  (flop_wr_en),
      .wr_addr(flop_wr_addr),
      .wr_data(flop_wr_data),
      .rd_en  (flop_rd_en),
      .rd_addr(flop_rd_addr),
      .rd_data(flop_rd_data)
  );

  logic   [TILE_WIDTH-1:0] tile_ref       [TILE_DEPTH];
  logic   [GRID_WIDTH-1:0] grid_ref       [GRID_DEPTH];
  logic   [FLOP_WIDTH-1:0] flop_ref       [FLOP_DEPTH];
  logic   [TILE_WIDTH-1:0] tile_expected;
  logic   [GRID_WIDTH-1:0] grid_expected;
  logic   [FLOP_WIDTH-1:0] flop_expected;
  int                      ram_clock;
  longint                  ram_reads;
  longint                  ram_collisions;

  // The first clocks write every address in turn, so that reads find data.
  // One clock in eight then reads the address being written.
  task automatic ram_drive(int clock);
    bit fill;
    bit collide;
    fill = (clock < GRID_DEPTH);
    collide = !fill && ($urandom_range(0, 7) == 0);
    tile_wr_en = fill || $urandom_range(0, 1);
    grid_wr_en = fill || $urandom_range(0, 1);
    flop_wr_en = fill || $urandom_range(0, 1);
    tile_wr_addr = fill ? ($clog2(TILE_DEPTH))'(clock) : ($clog2(TILE_DEPTH))'($urandom);
    grid_wr_addr = fill ?
        ($clog2(GRID_DEPTH))'(clock) : ($clog2(GRID_DEPTH))'($urandom_range(0, GRID_DEPTH - 1));
    flop_wr_addr = fill ? ($clog2(FLOP_DEPTH))'(clock) : ($clog2(FLOP_DEPTH))'($urandom);
    tile_wr_data = {$urandom, $urandom};
    grid_wr_data = {$urandom, $urandom, $urandom, $urandom};
    flop_wr_data = FLOP_WIDTH'($urandom);
    tile_rd_en = !fill && $urandom_range(0, 3) != 0;
    grid_rd_en = !fill && $urandom_range(0, 3) != 0;
    flop_rd_en = !fill && $urandom_range(0, 3) != 0;
    tile_rd_addr = collide ? tile_wr_addr : ($clog2(TILE_DEPTH))'($urandom);
    grid_rd_addr = collide ?
        grid_wr_addr : ($clog2(GRID_DEPTH))'($urandom_range(0, GRID_DEPTH - 1));
    flop_rd_addr = collide ? flop_wr_addr : ($clog2(FLOP_DEPTH))'($urandom);
  endtask

  // Expected read words of the coming edge, then the writes of that edge.
  task automatic ram_model();
    if (tile_rd_en) begin
      tile_expected = (tile_wr_en && tile_wr_addr == tile_rd_addr) ? 'x : tile_ref[tile_rd_addr];
      ram_collisions += (tile_wr_en && tile_wr_addr == tile_rd_addr);
      ram_reads++;
    end
    if (grid_rd_en) begin
      grid_expected = (grid_wr_en && grid_wr_addr == grid_rd_addr) ? 'x : grid_ref[grid_rd_addr];
      ram_reads++;
    end
    if (flop_rd_en) begin
      flop_expected = flop_ref[flop_rd_addr];
`ifdef HCE_SIM
      if (flop_wr_en && flop_wr_addr == flop_rd_addr) flop_expected = 'x;
`endif
      ram_reads++;
    end
    if (tile_wr_en) tile_ref[tile_wr_addr] = tile_wr_data;
    if (grid_wr_en) grid_ref[grid_wr_addr] = grid_wr_data;
    if (flop_wr_en) flop_ref[flop_wr_addr] = flop_wr_data;
  endtask

  initial begin
    ram_clock = 0;
    ram_drive(0);
    ram_model();
    repeat (RAM_CLOCKS) begin
      @(negedge clk);
      if (ram_clock >= GRID_DEPTH) begin
        if (tile_rd_data !== tile_expected) begin
          $fatal(1, "tile RAM read %h, expected %h", tile_rd_data, tile_expected);
        end
        if (grid_rd_data !== grid_expected) begin
          $fatal(1, "grid RAM read %h, expected %h", grid_rd_data, grid_expected);
        end
        if (flop_rd_data !== flop_expected) begin
          $fatal(1, "flop RAM read %h, expected %h", flop_rd_data, flop_expected);
        end
      end
      ram_clock++;
      ram_drive(ram_clock);
      ram_model();
    end
  end

  // --------------------------------------------------------------------------
  // Two-flop synchronizer
  // --------------------------------------------------------------------------
  localparam logic [2:0] SYNC_RESET = 3'b101;

  logic   [2:0] sync_in;
  logic   [2:0] sync_out;
  logic   [2:0] sync_pipe   [2];
  int           sync_clocks;
  longint       sync_checks;

  hce_sync #(
      .WIDTH      (3),
      .RESET_VALUE(SYNC_RESET)
  ) u_sync (
      .clk     (clk),
      .rst_n   (rst_sync_n),
      .async_in(sync_in),
      .sync_out(sync_out)
  );

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      sync_clocks <= 0;
    end else begin
      sync_clocks  <= sync_clocks + 1;
      sync_pipe[0] <= sync_in;
      sync_pipe[1] <= sync_pipe[0];
    end
  end

  always @(negedge clk) begin
    if (!rst_sync_n || (sync_clocks == 1)) begin
      if (sync_out !== SYNC_RESET) $fatal(1, "synchronizer left its reset value early");
      sync_checks++;
    end else if (sync_clocks >= 2) begin
      if (sync_out !== sync_pipe[1])
        $fatal(1, "synchronizer output %b, expected %b", sync_out, sync_pipe[1]);
      sync_checks++;
    end
    sync_in = 3'($urandom);
  end

  // --------------------------------------------------------------------------
  // Reset synchronizer
  // --------------------------------------------------------------------------
  // The synchronized reset falls with rst_n and rises after the second edge
  // that samples rst_n high.
  int     release_edges;
  longint reset_checks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges <= 0;
    end else if (release_edges < 2) begin
      release_edges <= release_edges + 1;
    end
  end

  always @(negedge clk) begin
    if (rst_sync_n !== (rst_n && (release_edges == 2))) begin
      $fatal(1, "synchronized reset %b after %0d release edges", rst_sync_n, release_edges);
    end
    reset_checks++;
  end

  always @(negedge rst_n) begin
    #1;
    if (rst_sync_n !== 1'b0) $fatal(1, "synchronized reset did not follow rst_n low");
    reset_checks++;
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  // Reset edges fall at a random point of the clock period, away from both
  // clock edges.
  task automatic reset_offset();
    #(50 + $urandom_range(0, CLOCK_HALF - 100) + ($urandom_range(0, 1) * CLOCK_HALF));
  endtask

  task automatic pulse_reset();
    @(posedge clk);
    reset_offset();
    rst_n = 1'b0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    reset_offset();
    rst_n = 1'b1;
  endtask

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "watchdog: the run did not end within %0d clocks", WATCHDOG_CLOCKS);
  end

  initial begin
    int first_run;
    int second_run;
    for (int tap = 0; tap < HCE_TAPS; tap++) begin
      stim[tap] = new();
      stim[tap].hold = 0;
    end
    adc_i = '0;
    adc_q = '0;
    tc_row = '0;
    sync_in = '0;
    first_run = $urandom_range(FIRST_RUN_MIN, FIRST_RUN_MAX);
    second_run = $urandom_range(SECOND_RUN_MIN, SECOND_RUN_MAX);

    // First reset, then a reset before the ring has filled
    repeat (3) @(posedge clk);
    reset_offset();
    rst_n = 1'b1;
    repeat (first_run) @(posedge clk);
    pulse_reset();

    // The ring wraps a few times, then a reset in full traffic
    repeat (second_run) @(posedge clk);
    pulse_reset();

    // Long enough for the row index to wrap
    repeat (LONG_RUN) @(posedge clk);
    @(negedge clk);

    $display("checked samples %0d: zero %0d, head %0d, write feed %0d, ring %0d", checked_samples,
             checked_zero, checked_head, checked_stage, checked_ring);
    $display("oldest ring row %0d, after row wrap %0d, previous blocks %0d", checked_ring_oldest,
             checked_row_wrap, checked_prev);
    $display("RAM reads %0d with %0d collisions, synchronizer checks %0d, reset checks %0d",
             ram_reads, ram_collisions, sync_checks, reset_checks);
    foreach (mode_count[key]) $display("mode %s drawn %0d times", key.name(), mode_count[key]);
    if ((checked_zero == 0) || (checked_head == 0) || (checked_stage == 0) || (checked_ring == 0) ||
        (checked_ring_oldest == 0) || (checked_row_wrap == 0) || (checked_prev == 0) ||
        (ram_collisions == 0) || (sync_checks == 0) || (reset_checks == 0) || (mode_count.num() != 6)) begin
      $fatal(1, "a check class was never exercised");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
