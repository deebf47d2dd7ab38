// ============================================================================
// tb_tap_ctrl.sv  Unit testbench of the tap controller
// ============================================================================

module tb_tap_ctrl;

  import tb_tap_ctrl_pkg::*;

  `include "hce_params.vh"
  `include "hce_record.vh"

  // -DHCE_TAP_WINDOW=N runs another window length than the generated one
`ifdef HCE_TAP_WINDOW
  localparam int WINDOW = `HCE_TAP_WINDOW;
`else
  `include "hce_farrow_coef.vh"
  localparam int WINDOW = FARROW_TAPS;
`endif

  localparam int RANDOM_COMMITS = 400;
  localparam int RESET_COMMITS = 60;
  localparam int RESET_EDGE = 900;
  localparam int WATCHDOG_PER_COMMIT = 400;
  localparam int DRAIN_EDGES = 48;
  localparam int HALF_PERIOD = 5;
  localparam int ROW_EDGE = HCE_LAT_ROW;
  localparam int WINDOW_EDGE = HCE_LAT_ROW + HCE_LAT_MEM;
  localparam int COEF_EDGE = HCE_LAT_ROW + HCE_LAT_MEM + HCE_LAT_FARROW;
  localparam int CLAMP_EDGE = 5;
  localparam int MODEL_EDGE = HCE_LAT_APPLY + 1;
  localparam int FIRST_CLOCK = -MODEL_EDGE;

  localparam int ROW_BITS = TAPS * HCE_ROW_ADDR_WIDTH;
  localparam int SEL_BITS = TAPS * LANES;
  localparam int OFFSET_BITS = OUTPUTS_MAX * TAPS * LANES * HCE_OFFSET_SEL_WIDTH;
  localparam int MU_BITS = OUTPUTS_MAX * TAPS * LANES * HCE_MU_WIDTH;
  localparam int COEF_BITS = OUTPUTS_MAX * TAPS * LANES * 2 * HCE_COEF_WIDTH;

  // ==========================================================================
  // Clock, reset and sequencer side
  // ==========================================================================
  logic clk = 1'b0;
  logic clock_on = 1'b0;
  logic rst_n = 1'b1;
  logic [TAPS*HCE_TF_WIDTH-1:0] seq_pend_fields;
  logic [TAPS-1:0] seq_pend_mask;
  logic seq_pend_valid;
  logic seq_apply;
  logic [HCE_LANE_BITS-1:0] seq_apply_lane;

  always #HALF_PERIOD clk = clock_on ? ~clk : 1'b0;

  // ==========================================================================
  // Units under test, one per build
  // ==========================================================================
  wire [ROW_BITS-1:0] duplex_row;
  wire [SEL_BITS-1:0] duplex_sel;
  wire [OFFSET_BITS/2-1:0] duplex_offset;
  wire [MU_BITS/2-1:0] duplex_mu;
  wire [COEF_BITS/2-1:0] duplex_coef;
  wire [TAPS-1:0] duplex_clamp;

  wire [ROW_BITS-1:0] array_row;
  wire [SEL_BITS-1:0] array_sel;
  wire [OFFSET_BITS-1:0] array_offset;
  wire [MU_BITS-1:0] array_mu;
  wire [COEF_BITS-1:0] array_coef;
  wire [TAPS-1:0] array_clamp;

  // tc_sel leads the window offsets by a clock, so it is checked a clock late
  logic [SEL_BITS-1:0] duplex_sel_late;
  logic [SEL_BITS-1:0] array_sel_late;

  always @(posedge clk) begin
    duplex_sel_late <= duplex_sel;
    array_sel_late  <= array_sel;
  end

  hce_tap_ctrl #(
      .OUTPUTS(1)
  ) u_duplex (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_pend_fields(seq_pend_fields),
      .seq_pend_mask  (seq_pend_mask),
      .seq_pend_valid (seq_pend_valid),
      .seq_apply      (seq_apply),
      .seq_apply_lane (seq_apply_lane),
      .tc_row         (duplex_row),
      .tc_sel         (duplex_sel),
      .tc_offset      (duplex_offset),
      .tc_mu          (duplex_mu),
      .tc_coef        (duplex_coef),
      .tc_clamp_ev    (duplex_clamp)
  );

  hce_tap_ctrl #(
      .OUTPUTS(2)
  ) u_array (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_pend_fields(seq_pend_fields),
      .seq_pend_mask  (seq_pend_mask),
      .seq_pend_valid (seq_pend_valid),
      .seq_apply      (seq_apply),
      .seq_apply_lane (seq_apply_lane),
      .tc_row         (array_row),
      .tc_sel         (array_sel),
      .tc_offset      (array_offset),
      .tc_mu          (array_mu),
      .tc_coef        (array_coef),
      .tc_clamp_ev    (array_clamp)
  );

  // ==========================================================================
  // Models and stimulus
  // ==========================================================================
  tap_model duplex_model;
  tap_model array_model;
  stimulus plan;
  commit_c schedule[longint];
  commit_c pending;
  longint edge_count = -1;
  longint next_free_edge = 0;
  bit stimulus_done = 0;
  longint checked_values = 0;
  int commits_applied = 0;
  int lane_commits[LANES];
  bit [HCE_ROW_ADDR_WIDTH-1:0] duplex_row_seen[HISTORY][TAPS];
  bit [HCE_ROW_ADDR_WIDTH-1:0] array_row_seen[HISTORY][TAPS];

  int random_commits;
  int watchdog_edges;
  int run_edges;
  bit verbose;

  // A run starts from reset with fresh models and a fresh commit plan
  task automatic start_run(int commits, bit directed_steps);
    duplex_model = new("duplex", 1, WINDOW);
    array_model = new("array", 2, WINDOW);
    plan = new(commits, directed_steps);
    pending = null;
    schedule.delete();
    next_free_edge  = 0;
    stimulus_done   = 0;
    commits_applied = 0;
    foreach (lane_commits[k]) lane_commits[k] = 0;
    watchdog_edges = 20000 + WATCHDOG_PER_COMMIT * commits;
    run_edges = 0;
  endtask

  function automatic bit [TAPS*HCE_TF_WIDTH-1:0] noise_fields();
    bit [TAPS*HCE_TF_WIDTH-1:0] v;
    for (int i = 0; i < TAPS * HCE_TF_WIDTH; i += 32) v[i+:32] = $urandom;
    return v;
  endfunction

  // Sequencer registers, updated at every edge E(edge_count)
  always @(negedge rst_n) begin
    edge_count = -1;
    seq_pend_valid <= 1'b0;
    seq_apply <= 1'b0;
  end

  always @(posedge clk) begin
    run_edges++;
    if (run_edges > watchdog_edges) $fatal(1, "watchdog: no end after %0d clocks", watchdog_edges);
    if (rst_n) begin
      edge_count <= edge_count + 1;
      if (pending == null && !stimulus_done && edge_count + 1 >= next_free_edge) begin
        pending = plan.next(edge_count + 1);
        if (pending == null) begin
          stimulus_done = 1;
        end else begin
          schedule[pending.clock] = pending;
        end
      end

      if (pending != null && edge_count + 1 >= pending.start_edge) begin
        bit [TAPS*HCE_TF_WIDTH-1:0] fields;
        for (int t = 0; t < TAPS; t++) begin
          fields[t*HCE_TF_WIDTH+:HCE_TF_WIDTH] = pack_record(pending.rec[t]);
        end
        seq_pend_valid  <= 1'b1;
        seq_pend_fields <= fields;
        seq_pend_mask   <= pending.mask;
      end else begin
        seq_pend_valid  <= 1'b0;
        seq_pend_fields <= noise_fields();
        seq_pend_mask   <= TAPS'($urandom);
      end

      if (pending != null && edge_count + 1 == pending.clock + HCE_LAT_APPLY) begin
        seq_apply <= 1'b1;
        seq_apply_lane <= pending.lane;
        if (verbose) begin
          $display("commit at sample %0d (clock %0d lane %0d), mask %h: %s",
                   4 * pending.clock + pending.lane, pending.clock, pending.lane, pending.mask,
                   pending.label);
        end
        commits_applied++;
        lane_commits[pending.lane]++;
        next_free_edge = pending.clock + HCE_LAT_APPLY + 1;
        pending = null;
      end else begin
        seq_apply <= 1'b0;
        seq_apply_lane <= HCE_LANE_BITS'($urandom);
      end
    end
  end

  // The models follow the clock that the units process at this edge
  always @(posedge clk) begin
    if (rst_n) begin
      automatic longint  m = edge_count + 1 - MODEL_EDGE;
      automatic commit_c c = schedule.exists(m) ? schedule[m] : null;
      duplex_model.step(m, c);
      array_model.step(m, c);
      if (schedule.exists(m - HISTORY)) schedule.delete(m - HISTORY);
    end
  end

  // ==========================================================================
  // Checks, after each edge
  // ==========================================================================
  function automatic void mismatch(string build, string what, longint m, int o, int t, int k,
                                   longint got, longint want);
    $fatal(1, "%s %s mismatch: clock %0d output %0d tap %0d lane %0d: got %0d, expected %0d",
           build, what, m, o, t, k, got, want);
  endfunction

  function automatic longint signed_field(logic [COEF_BITS-1:0] bus, int lsb, int width);
    bit [63:0] v = 64'(bus[lsb+:32]);
    longint value = longint'(v & ((64'd1 << width) - 1));
    if (value >= (longint'(1) << (width - 1))) value -= longint'(1) << width;
    return value;
  endfunction

  // Buses arrive four-state, so an unknown bit fails the comparison
  task automatic check_build(string build, tap_model model, logic [ROW_BITS-1:0] row_bus,
                             logic [SEL_BITS-1:0] sel_bus, logic [OFFSET_BITS-1:0] offset_bus,
                             logic [MU_BITS-1:0] mu_bus, logic [COEF_BITS-1:0] coef_bus,
                             logic [TAPS-1:0] clamp_bus,
                             ref bit [HCE_ROW_ADDR_WIDTH-1:0] rows[HISTORY][TAPS]);
    longint e = edge_count;
    int outputs = model.outputs;

    // Clamp events
    if (e - CLAMP_EDGE >= FIRST_CLOCK) begin
      longint m = e - CLAMP_EDGE;
      int slot = int'(m & (HISTORY - 1));
      for (int t = 0; t < TAPS; t++) begin
        if (clamp_bus[t] !== model.exp_clamp[slot][t])
          mismatch(build, "tc_clamp_ev", m, 0, t, 0, clamp_bus[t], model.exp_clamp[slot][t]);
      end
      checked_values += TAPS;
    end

    // Block rows
    if (e - ROW_EDGE >= FIRST_CLOCK) begin
      longint m = e - ROW_EDGE;
      int slot = int'(m & (HISTORY - 1));
      for (int t = 0; t < TAPS; t++) begin
        logic [HCE_ROW_ADDR_WIDTH-1:0] want = model.exp_row[slot][t][HCE_ROW_ADDR_WIDTH-1:0];
        logic [HCE_ROW_ADDR_WIDTH-1:0] got = row_bus[t*HCE_ROW_ADDR_WIDTH+:HCE_ROW_ADDR_WIDTH];
        if (got !== want) mismatch(build, "tc_row", m, 0, t, 0, got, want);
        rows[slot][t] = got;
      end
      checked_values += TAPS;
    end

    // Lane selects, windows and fractions
    if (e - WINDOW_EDGE >= FIRST_CLOCK + 1) begin
      longint m = e - WINDOW_EDGE;
      int slot = int'(m & (HISTORY - 1));
      int prev_slot = int'((m - 1) & (HISTORY - 1));
      for (int t = 0; t < TAPS; t++) begin
        for (int k = 0; k < LANES; k++) begin
          logic sel = sel_bus[t*LANES+k];
          if (sel !== model.exp_sel[slot][t][k])
            mismatch(build, "tc_sel", m, 0, t, k, sel, model.exp_sel[slot][t][k]);
          for (int o = 0; o < outputs; o++) begin
            int element = (o * TAPS + t) * LANES + k;
            logic [HCE_OFFSET_SEL_WIDTH-1:0] offset_bits =
                offset_bus[element*HCE_OFFSET_SEL_WIDTH+:HCE_OFFSET_SEL_WIDTH];
            logic [HCE_MU_WIDTH-1:0] mu_bits = mu_bus[element*HCE_MU_WIDTH+:HCE_MU_WIDTH];
            longint offset = longint'(offset_bits);
            longint mu = longint'(mu_bits);
            longint row = longint'(sel ? rows[prev_slot][t] : rows[slot][t]);
            longint oldest = (8 * row + offset) & ((longint'(1) << 17) - 1);
            longint want_oldest = model.exp_start[slot][o][t][k] & ((longint'(1) << 17) - 1);
            if ($isunknown(offset_bits) || offset != model.exp_offset[slot][o][t][k])
              mismatch(build, "tc_offset", m, o, t, k, offset, model.exp_offset[slot][o][t][k]);
            if ($isunknown(mu_bits) || mu != model.exp_mu[slot][o][t][k])
              mismatch(build, "tc_mu", m, o, t, k, mu, model.exp_mu[slot][o][t][k]);
            if (oldest != want_oldest)
              mismatch(build, "oldest window sample", m, o, t, k, oldest, want_oldest);
            if (offset + WINDOW - 1 > 63)
              mismatch(build, "window end in block", m, o, t, k, offset + WINDOW - 1, 63);
          end
        end
      end
      checked_values += TAPS * LANES * (1 + 3 * outputs);
    end

    // Coefficients
    if (e - COEF_EDGE >= FIRST_CLOCK) begin
      longint m = e - COEF_EDGE;
      int slot = int'(m & (HISTORY - 1));
      for (int o = 0; o < outputs; o++) begin
        for (int t = 0; t < TAPS; t++) begin
          for (int k = 0; k < LANES; k++) begin
            int element = (o * TAPS + t) * LANES + k;
            int lsb = element * 2 * HCE_COEF_WIDTH;
            longint got_i = signed_field(coef_bus, lsb, HCE_COEF_WIDTH);
            longint got_q = signed_field(coef_bus, lsb + HCE_COEF_WIDTH, HCE_COEF_WIDTH);
            if ($isunknown(coef_bus[lsb+:2*HCE_COEF_WIDTH]))
              mismatch(build, "tc_coef unknown", m, o, t, k, 0, 0);
            if (got_i != model.exp_coef_i[slot][o][t][k])
              mismatch(build, "tc_coef I", m, o, t, k, got_i, model.exp_coef_i[slot][o][t][k]);
            if (got_q != model.exp_coef_q[slot][o][t][k])
              mismatch(build, "tc_coef Q", m, o, t, k, got_q, model.exp_coef_q[slot][o][t][k]);
          end
        end
      end
      checked_values += 2 * outputs * TAPS * LANES;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && edge_count >= 0) begin
      check_build("duplex", duplex_model, duplex_row, duplex_sel_late, {
                  {(OFFSET_BITS / 2) {1'b0}}, duplex_offset}, {{(MU_BITS / 2) {1'b0}}, duplex_mu}, {
                  {(COEF_BITS / 2) {1'b0}}, duplex_coef}, duplex_clamp, duplex_row_seen);
      check_build("array", array_model, array_row, array_sel_late, array_offset, array_mu,
                  array_coef, array_clamp, array_row_seen);
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================
  function automatic void require(bit condition, string what);
    if (!condition) $fatal(1, "stimulus did not reach: %s", what);
  endfunction

  task automatic report_run(string name);
    automatic int angles = 0;
    foreach (array_model.angle_seen[a]) angles += array_model.angle_seen[a];
    $display(
        "tap_ctrl %s: W %0d, %0d edges, %0d commits (lanes %0d %0d %0d %0d), %0d values checked",
        name, WINDOW, edge_count + 1, commits_applied, lane_commits[0], lane_commits[1],
        lane_commits[2], lane_commits[3], checked_values);
    $display("tap_ctrl %s: %0d clamp clocks, %0d restarts, %0d loads at a bound, %0d ramps cut",
             name, array_model.clamp_clocks, array_model.restarts, array_model.bound_loads,
             array_model.ramps_cut);
    $display(
        "tap_ctrl %s: largest n %0d, largest offset %0d, widest spread %0d, %0d of 4096 angles",
        name, array_model.n_max, array_model.offset_max, array_model.spread_max, angles);
  endtask

  initial begin
    automatic int angles = 0;
    if (!$value$plusargs("commits=%d", random_commits)) random_commits = RANDOM_COMMITS;
    verbose = $test$plusargs("verbose");
    seq_pend_valid = 1'b0;
    seq_apply = 1'b0;
    seq_apply_lane = '0;
    seq_pend_mask = '0;
    seq_pend_fields = '0;

    // First run: reset released before the clock starts. The reset falls
    // after time 0, so that every asynchronous reset sees an edge.
    #1 rst_n = 1'b0;
    start_run(random_commits, 1);
    #(4 * HALF_PERIOD + 1) rst_n = 1'b1;
    #1 clock_on = 1'b1;
    wait (stimulus_done);
    repeat (DRAIN_EDGES) @(negedge clk);
    report_run("directed and random");
    foreach (array_model.angle_seen[a]) angles += array_model.angle_seen[a];
    require(array_model.restarts > 20, "restarts from a bound");
    require(array_model.bound_loads > 20, "loads at a bound");
    require(array_model.n_max == 8199, "largest integer delay");
    require(array_model.ramps_cut > 10, "gain loads inside a ramp");
    require(angles == 4096, "every angle");
    require(lane_commits[0] > 20 && lane_commits[3] > 20, "commits in every lane");

    // Second run, cut by an asynchronous reset with commits in flight
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    start_run(random_commits, 0);
    rst_n = 1'b1;
    wait (edge_count == RESET_EDGE);
    require(plan.random_done > 4, "commits before the reset");
    @(posedge clk);
    #(HALF_PERIOD / 2) rst_n = 1'b0;
    repeat (4) @(negedge clk);

    // Third run from the reset of the second
    start_run(RESET_COMMITS, 0);
    rst_n = 1'b1;
    wait (stimulus_done);
    repeat (DRAIN_EDGES) @(negedge clk);
    report_run("after reset");

    if (u_duplex.u_tap_ctrl_checker.failures != 0 || u_array.u_tap_ctrl_checker.failures != 0) begin
      $fatal(1, "checker assertions failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
