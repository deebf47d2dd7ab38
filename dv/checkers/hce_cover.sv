// ============================================================================
// hce_cover.sv  Test plan cover points of the duplex top
// ============================================================================

module hce_cover (
    clk,
    rst_n,
    s_axi_awaddr,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rvalid,
    s_axi_rready,
    trigger,
    dac_a_i,
    dac_a_q,
    dac_b_i,
    dac_b_q,
    seq_pend_fields,
    seq_pend_mask,
    seq_apply,
    seq_apply_lane,
    host_wr_late,
    host_wr_busy,
    tc_clamp_ev,
    tap_n,
    comb_sat_i,
    comb_sat_q
);

  `include "hce_params.vh"
  `include "hce_record.vh"
  `include "hce_regmap.vh"

  localparam int     SAT_WIDTH      = HCE_SAT_COUNT_WIDTH;
  localparam int     N_WIDTH        = HCE_INT_WIDTH;
  localparam int     N_TOP          = (1 << HCE_DELAY_INT) - 1;
  localparam longint N_STAGE        = 6;
  localparam int     COMMIT_QUIET   = 8;
  localparam longint HISTORY_MARGIN = 10;
  localparam longint LEAD           = HCE_COMMIT_LEAD;
  localparam int     WORD_LSB       = 2;
  localparam logic [HCE_DAC_WIDTH-1:0] CODE_TOP    = 16'h7FFF;
  localparam logic [HCE_DAC_WIDTH-1:0] CODE_BOTTOM = 16'h8000;
  localparam int     NEAR_CODES     = 8;

  input logic clk;
  input logic rst_n;
  input logic [HCE_ADDR_WIDTH-1:0] s_axi_awaddr;
  input logic s_axi_awvalid;
  input logic s_axi_awready;
  input logic [HCE_DATA_WIDTH-1:0] s_axi_wdata;
  input logic [HCE_DATA_WIDTH/8-1:0] s_axi_wstrb;
  input logic s_axi_wvalid;
  input logic s_axi_wready;
  input logic [1:0] s_axi_bresp;
  input logic s_axi_bvalid;
  input logic s_axi_bready;
  input logic s_axi_arvalid;
  input logic s_axi_arready;
  input logic s_axi_rvalid;
  input logic s_axi_rready;
  input logic trigger;
  input logic [HCE_DAC_BUS_WIDTH-1:0] dac_a_i;
  input logic [HCE_DAC_BUS_WIDTH-1:0] dac_a_q;
  input logic [HCE_DAC_BUS_WIDTH-1:0] dac_b_i;
  input logic [HCE_DAC_BUS_WIDTH-1:0] dac_b_q;
  input logic [HCE_TAPS*HCE_TF_WIDTH-1:0] seq_pend_fields;
  input logic [HCE_TAPS-1:0] seq_pend_mask;
  input logic seq_apply;
  input logic [HCE_LANE_BITS-1:0] seq_apply_lane;
  input logic host_wr_late;
  input logic host_wr_busy;
  input logic [HCE_TAPS-1:0] tc_clamp_ev;
  input logic [HCE_TAPS*HCE_LANES*N_WIDTH-1:0] tap_n;
  input logic [HCE_OUTPUTS*SAT_WIDTH-1:0] comb_sat_i;
  input logic [HCE_OUTPUTS*SAT_WIDTH-1:0] comb_sat_q;

  typedef struct {
    logic [HCE_ADDR_WIDTH-1:0]   address;
    logic [HCE_DATA_WIDTH-1:0]   data;
    logic [HCE_DATA_WIDTH/8-1:0] strobe;
    longint                      k;
  } write_t;

  function automatic bit is_register(logic [HCE_ADDR_WIDTH-1:0] address,
                                     logic [HCE_ADDR_WIDTH-1:0] register);
    return address[HCE_ADDR_WIDTH-1:WORD_LSB] == register[HCE_ADDR_WIDTH-1:WORD_LSB];
  endfunction

  function automatic logic [N_WIDTH-1:0] n_of(int tap, int lane);
    return tap_n[(HCE_LANES*tap+lane)*N_WIDTH+:N_WIDTH];
  endfunction

  // Any I or Q lane of a DAC word with a code from low to high
  function automatic bit any_code(logic [HCE_DAC_BUS_WIDTH-1:0] bus_i,
                                  logic [HCE_DAC_BUS_WIDTH-1:0] bus_q,
                                  logic [HCE_DAC_WIDTH-1:0] low, logic [HCE_DAC_WIDTH-1:0] high);
    logic [HCE_DAC_WIDTH-1:0] code_i;
    logic [HCE_DAC_WIDTH-1:0] code_q;
    for (int lane = 0; lane < HCE_LANES; lane++) begin
      code_i = bus_i[HCE_DAC_WIDTH*lane+:HCE_DAC_WIDTH];
      code_q = bus_q[HCE_DAC_WIDTH*lane+:HCE_DAC_WIDTH];
      if ((code_i >= low && code_i <= high) || (code_q >= low && code_q <= high))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit one_apart(logic [N_WIDTH-1:0] first, logic [N_WIDTH-1:0] second);
    return second == first + 1'b1 || first == second + 1'b1;
  endfunction

  // ==========================================================================
  // Clock count
  // ==========================================================================
  // The count follows rst_n itself, as the synchronizer inside the block
  // does. high_edges is m + 2 at E(m), so k is the clock of the edge.
  longint high_edges = 0;
  longint k;
  logic   active;

  assign k = high_edges - 2;
  assign active = rst_n && high_edges >= 2;

  always @(posedge clk) begin
    high_edges <= rst_n ? high_edges + 1 : 0;
  end

  // ==========================================================================
  // Host writes and commits
  // ==========================================================================
  // Responses come in order, so the commit registers and the pending commit
  // are followed as they were at the acceptance of each write.
  logic                        aw_held = 1'b0;
  logic                        w_held = 1'b0;
  logic [HCE_ADDR_WIDTH-1:0]   aw_address;
  logic [HCE_DATA_WIDTH-1:0]   w_data;
  logic [HCE_DATA_WIDTH/8-1:0] w_strobe;
  write_t                      outstanding[$];

  logic [HCE_DATA_WIDTH-1:0]   commit_lo = '0;
  logic [HCE_DATA_WIDTH-1:0]   commit_hi = '0;
  logic                        pending = 1'b0;
  longint                      pending_time = 0;
  logic                        late_seen = 1'b0;
  logic                        busy_seen = 1'b0;

  logic                        hit_late = 1'b0;
  logic                        hit_busy = 1'b0;
  logic                        hit_cancel_outside = 1'b0;
  logic                        hit_cancel_inside = 1'b0;

  wire aw_handshake = s_axi_awvalid && s_axi_awready;
  wire w_handshake = s_axi_wvalid && s_axi_wready;
  wire b_handshake = s_axi_bvalid && s_axi_bready;
  wire write_accept = (aw_handshake || aw_held) && (w_handshake || w_held);
  wire response_okay = s_axi_bresp == 2'b00;

  always @(posedge clk) begin
    write_t entry;
    longint time_value;
    logic   late;
    logic   busy;
    logic   cancel_outside;
    logic   cancel_inside;

    late = 1'b0;
    busy = 1'b0;
    cancel_outside = 1'b0;
    cancel_inside = 1'b0;

    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      outstanding.delete();
      commit_lo <= '0;
      commit_hi <= '0;
      pending <= 1'b0;
      late_seen <= 1'b0;
      busy_seen <= 1'b0;
    end else begin

      // Acceptance at the later of the two handshakes
      if (aw_handshake) aw_address <= s_axi_awaddr;
      if (w_handshake) begin
        w_data <= s_axi_wdata;
        w_strobe <= s_axi_wstrb;
      end
      if (write_accept) begin
        entry.address = aw_handshake ? s_axi_awaddr : aw_address;
        entry.data = w_handshake ? s_axi_wdata : w_data;
        entry.strobe = w_handshake ? s_axi_wstrb : w_strobe;
        entry.k = k;
        outstanding.push_back(entry);
        aw_held <= 1'b0;
        w_held <= 1'b0;
      end else begin
        aw_held <= aw_held || aw_handshake;
        w_held <= w_held || w_handshake;
      end

      // Refusal events of the write waiting for its response
      if (outstanding.size() != 0) begin
        if (host_wr_late) late_seen <= 1'b1;
        if (host_wr_busy) busy_seen <= 1'b1;
      end

      // Outcome at the response
      if (b_handshake && outstanding.size() != 0) begin
        entry = outstanding.pop_front();
        late_seen <= 1'b0;
        busy_seen <= 1'b0;
        if (entry.strobe == '1 && response_okay && is_register(entry.address, HCE_REG_COMMIT_LO))
          commit_lo <= entry.data;
        if (entry.strobe == '1 && response_okay && is_register(entry.address, HCE_REG_COMMIT_HI))
          commit_hi <= entry.data;
        if (entry.strobe == '1 && is_register(entry.address, HCE_REG_COMMIT_CTRL)) begin
          time_value = longint'({commit_hi, commit_lo});
          if (entry.data[HCE_COMMIT_CANCEL]) begin
            if (pending && entry.k < pending_time / 4) begin
              cancel_outside = pending_time >= 4 * entry.k + LEAD;
              cancel_inside = !cancel_outside;
              if (cancel_outside) pending <= 1'b0;
            end
          end else if (response_okay) begin
            pending <= 1'b1;
            pending_time <= time_value;
          end else begin
            busy = busy_seen && pending && entry.k < pending_time / 4;
            late = late_seen && !busy && time_value < 4 * entry.k + LEAD;
          end
        end
      end
    end

    hit_late <= late;
    hit_busy <= busy;
    hit_cancel_outside <= cancel_outside;
    hit_cancel_inside <= cancel_inside;
  end

  // ==========================================================================
  // Taps
  // ==========================================================================
  // tap_n is registered at E(m + 5) for output clock m and sampled one edge
  // later. A tap's integer delays are left alone for COMMIT_QUIET clocks
  // after its commit, so that a carry is never a jump of the commit.
  logic [HCE_TAPS-1:0]  enabled = '0;
  int                   quiet[HCE_TAPS];
  logic [N_WIDTH-1:0]   lane3_prev[HCE_TAPS];

  logic [HCE_LANES-1:0] hit_commit_lane = '0;
  logic [HCE_LANES-1:0] hit_carry = '0;
  logic                 hit_clamp_zero = 1'b0;
  logic                 hit_clamp_top = 1'b0;
  logic                 hit_history = 1'b0;
  logic                 hit_all_taps = 1'b0;

  always @(posedge clk) begin
    logic [HCE_LANES-1:0] commit_lane;
    logic [HCE_LANES-1:0] carry;
    logic                 clamp_zero;
    logic                 clamp_top;
    logic                 history;

    commit_lane = '0;
    carry = '0;
    clamp_zero = 1'b0;
    clamp_top = 1'b0;
    history = 1'b0;

    if (!rst_n) begin
      enabled <= '0;
      foreach (quiet[tap]) quiet[tap] <= 0;
    end else begin

      // Commits and enables
      for (int tap = 0; tap < HCE_TAPS; tap++) begin
        if (seq_apply && seq_pend_mask[tap]) begin
          quiet[tap] <= COMMIT_QUIET;
          if (seq_pend_fields[tap*HCE_TF_WIDTH+HCE_TF_LOAD_LSB+HCE_C_LD_ENABLE])
            enabled[tap] <= seq_pend_fields[tap*HCE_TF_WIDTH+HCE_TF_ENABLE_LSB];
        end else if (quiet[tap] != 0) begin
          quiet[tap] <= quiet[tap] - 1;
        end
      end
      for (int lane = 0; lane < HCE_LANES; lane++)
        commit_lane[lane] = seq_apply && seq_apply_lane == HCE_LANE_BITS'(lane)
                            && seq_pend_mask != '0;

      // Integer delays of output clock k - N_STAGE
      for (int tap = 0; tap < HCE_TAPS; tap++) begin
        if (enabled[tap] && quiet[tap] == 0 && k > N_STAGE) begin
          for (int lane = 0; lane < HCE_LANES - 1; lane++)
            if (one_apart(n_of(tap, lane), n_of(tap, lane + 1))) carry[lane] = 1'b1;
          if (one_apart(lane3_prev[tap], n_of(tap, 0))) carry[HCE_LANES-1] = 1'b1;
        end
        for (int lane = 0; lane < HCE_LANES; lane++) begin
          if (tc_clamp_ev[tap] && n_of(tap, lane) == '0) clamp_zero = 1'b1;
          if (tc_clamp_ev[tap] && n_of(tap, lane) == N_WIDTH'(N_TOP)) clamp_top = 1'b1;
          if (enabled[tap] && k >= N_STAGE
              && longint'(n_of(tap, lane)) > 4 * (k - N_STAGE) + longint'(lane) + HISTORY_MARGIN)
            history = 1'b1;
        end
      end
    end

    for (int tap = 0; tap < HCE_TAPS; tap++) lane3_prev[tap] <= n_of(tap, HCE_LANES - 1);

    hit_commit_lane <= commit_lane;
    hit_carry <= carry;
    hit_clamp_zero <= clamp_zero;
    hit_clamp_top <= clamp_top;
    hit_history <= history;
    hit_all_taps <= rst_n && enabled == '1;
  end

  // ==========================================================================
  // Outputs, trigger, reset and host bus
  // ==========================================================================
  logic                             trigger_prev = 1'b1;
  logic                             active_prev = 1'b0;
  logic                             axi_busy_prev = 1'b0;
  logic                             dac_busy_prev = 1'b0;
  logic [HCE_OUTPUTS*SAT_WIDTH-1:0] sat_i_prev = '0;
  logic [HCE_OUTPUTS*SAT_WIDTH-1:0] sat_q_prev = '0;

  logic [HCE_OUTPUTS-1:0]           hit_sat_i = '0;
  logic [HCE_OUTPUTS-1:0]           hit_sat_q = '0;
  logic                             hit_trigger = 1'b0;
  logic                             hit_reset_axi = 1'b0;
  logic                             hit_reset_samples = 1'b0;
  logic                             hit_read_write = 1'b0;
  logic                             hit_b_stall = 1'b0;
  logic                             hit_r_stall = 1'b0;
  logic [HCE_OUTPUTS-1:0]           hit_top = '0;
  logic [HCE_OUTPUTS-1:0]           hit_bottom = '0;
  logic [HCE_OUTPUTS-1:0]           hit_below_top = '0;
  logic [HCE_OUTPUTS-1:0]           hit_above_bottom = '0;

  always @(posedge clk) begin
    trigger_prev <= trigger;
    active_prev <= active;
    axi_busy_prev <= s_axi_awvalid || s_axi_wvalid || s_axi_bvalid || s_axi_arvalid
                     || s_axi_rvalid || outstanding.size() != 0;
    dac_busy_prev <= dac_a_i != '0 || dac_a_q != '0 || dac_b_i != '0 || dac_b_q != '0;
    sat_i_prev <= comb_sat_i;
    sat_q_prev <= comb_sat_q;

    // A count that moves away from zero saw a saturated sample
    for (int port = 0; port < HCE_OUTPUTS; port++) begin
      hit_sat_i[port] <= active && comb_sat_i[SAT_WIDTH*port+:SAT_WIDTH] != '0
                         && comb_sat_i[SAT_WIDTH*port+:SAT_WIDTH]
                            != sat_i_prev[SAT_WIDTH*port+:SAT_WIDTH];
      hit_sat_q[port] <= active && comb_sat_q[SAT_WIDTH*port+:SAT_WIDTH] != '0
                         && comb_sat_q[SAT_WIDTH*port+:SAT_WIDTH]
                            != sat_q_prev[SAT_WIDTH*port+:SAT_WIDTH];
    end

    // Rails and the codes just inside them, two's complement; output 0 is
    // dac_b and output 1 is dac_a
    hit_top[0] <= active && any_code(dac_b_i, dac_b_q, CODE_TOP, CODE_TOP);
    hit_top[1] <= active && any_code(dac_a_i, dac_a_q, CODE_TOP, CODE_TOP);
    hit_bottom[0] <= active && any_code(dac_b_i, dac_b_q, CODE_BOTTOM, CODE_BOTTOM);
    hit_bottom[1] <= active && any_code(dac_a_i, dac_a_q, CODE_BOTTOM, CODE_BOTTOM);
    hit_below_top[0] <= active && any_code(dac_b_i, dac_b_q, CODE_TOP - NEAR_CODES, CODE_TOP - 1'b1);
    hit_below_top[1] <= active && any_code(dac_a_i, dac_a_q, CODE_TOP - NEAR_CODES, CODE_TOP - 1'b1);
    hit_above_bottom[0] <= active && any_code(dac_b_i, dac_b_q, CODE_BOTTOM + 1'b1,
                                              CODE_BOTTOM + NEAR_CODES);
    hit_above_bottom[1] <= active && any_code(dac_a_i, dac_a_q, CODE_BOTTOM + 1'b1,
                                              CODE_BOTTOM + NEAR_CODES);

    hit_trigger <= active && k > 0 && trigger && !trigger_prev;
    hit_reset_axi <= !rst_n && active_prev && axi_busy_prev;
    hit_reset_samples <= !rst_n && active_prev && dac_busy_prev;
    hit_read_write <= active && write_accept && s_axi_arvalid && s_axi_arready;
    hit_b_stall <= active && s_axi_bvalid && !s_axi_bready;
    hit_r_stall <= active && s_axi_rvalid && !s_axi_rready;
  end

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // One point a line, because the points of a generate loop share their
  // source line and would be merged into one in the coverage data.
  c_commit_lane0      : cover property (hit_commit_lane[0]);
  c_commit_lane1      : cover property (hit_commit_lane[1]);
  c_commit_lane2      : cover property (hit_commit_lane[2]);
  c_commit_lane3      : cover property (hit_commit_lane[3]);
  c_commit_late       : cover property (hit_late);
  c_commit_busy       : cover property (hit_busy);
  c_cancel_outside    : cover property (hit_cancel_outside);
  c_cancel_inside     : cover property (hit_cancel_inside);

  c_carry_lane0_1     : cover property (hit_carry[0]);
  c_carry_lane1_2     : cover property (hit_carry[1]);
  c_carry_lane2_3     : cover property (hit_carry[2]);
  c_carry_lane3_0     : cover property (hit_carry[3]);
  c_clamp_zero        : cover property (hit_clamp_zero);
  c_clamp_top         : cover property (hit_clamp_top);
  c_before_history    : cover property (hit_history);
  c_all_taps          : cover property (hit_all_taps);

  c_sat_i_out0        : cover property (hit_sat_i[0]);
  c_sat_q_out0        : cover property (hit_sat_q[0]);
  c_sat_i_out1        : cover property (hit_sat_i[1]);
  c_sat_q_out1        : cover property (hit_sat_q[1]);
  c_top_out0          : cover property (hit_top[0]);
  c_top_out1          : cover property (hit_top[1]);
  c_bottom_out0       : cover property (hit_bottom[0]);
  c_bottom_out1       : cover property (hit_bottom[1]);
  c_below_top_out0    : cover property (hit_below_top[0]);
  c_below_top_out1    : cover property (hit_below_top[1]);
  c_above_bottom_out0 : cover property (hit_above_bottom[0]);
  c_above_bottom_out1 : cover property (hit_above_bottom[1]);

  c_trigger           : cover property (hit_trigger);
  c_reset_axi         : cover property (hit_reset_axi);
  c_reset_samples     : cover property (hit_reset_samples);
  c_read_write        : cover property (hit_read_write);
  c_b_backpressure    : cover property (hit_b_stall);
  c_r_backpressure    : cover property (hit_r_stall);

endmodule

// ============================================================================
// Binding
// ============================================================================
// tap_n is the tap controller's integer delay per tap and lane, which is not
// a port of the top.
bind hce_duplex_top hce_cover u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axi_awaddr   (s_axi_awaddr),
    .s_axi_awvalid  (s_axi_awvalid),
    .s_axi_awready  (s_axi_awready),
    .s_axi_wdata    (s_axi_wdata),
    .s_axi_wstrb    (s_axi_wstrb),
    .s_axi_wvalid   (s_axi_wvalid),
    .s_axi_wready   (s_axi_wready),
    .s_axi_bresp    (s_axi_bresp),
    .s_axi_bvalid   (s_axi_bvalid),
    .s_axi_bready   (s_axi_bready),
    .s_axi_arvalid  (s_axi_arvalid),
    .s_axi_arready  (s_axi_arready),
    .s_axi_rvalid   (s_axi_rvalid),
    .s_axi_rready   (s_axi_rready),
    .trigger        (trigger),
    .dac_a_i        (dac_a_i),
    .dac_a_q        (dac_a_q),
    .dac_b_i        (dac_b_i),
    .dac_b_q        (dac_b_q),
    .seq_pend_fields(seq_pend_fields),
    .seq_pend_mask  (seq_pend_mask),
    .seq_apply      (seq_apply),
    .seq_apply_lane (seq_apply_lane),
    .host_wr_late   (u_host.host_wr_late),
    .host_wr_busy   (u_host.host_wr_busy),
    .tc_clamp_ev    (tc_clamp_ev),
    .tap_n          (u_tap_ctrl.tc_n_s5),
    .comb_sat_i     (comb_sat_i),
    .comb_sat_q     (comb_sat_q)
);
