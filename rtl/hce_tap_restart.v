// ============================================================================
// hce_tap_restart.v  Load and restart values of the delay accumulator
// ============================================================================

module hce_tap_restart (
    clk,
    pend_valid,
    pend_load_delay,
    pend_delay,
    rate_negative,
    restart_steps,
    load_delay_q,
    alt_q,
    alt_out_q,
    loop_out_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DW = HCE_DELAY_WIDTH;
  localparam SW = HCE_RATE_WIDTH + 4;
  localparam ALT_COUNT = 2 * HCE_LANES + 1;
  localparam SPLIT = SW / 2;
  localparam MID = SW - SPLIT;
  localparam HW = DW - SW;
  localparam [DW-1:0] DELAY_MAX = {DW{1'b1}};

  input wire clk;
  input wire pend_valid;
  input wire pend_load_delay;
  input wire [DW-1:0] pend_delay;
  input wire rate_negative;
  input wire [(ALT_COUNT-1)*SW-1:0] restart_steps;
  output reg load_delay_q;
  output reg [ALT_COUNT*DW-1:0] alt_q;
  output reg [ALT_COUNT-1:0] alt_out_q;
  output reg [ALT_COUNT-1:0] loop_out_q;

  // ==========================================================================
  // Pending load
  // ==========================================================================
  reg [DW-1:0] load_value_q;

  always @(posedge clk) begin
    if (pend_valid) begin
      load_delay_q <= pend_load_delay;
      load_value_q <= pend_delay;
    end
  end

  // ==========================================================================
  // Sums from the loaded delay and from the restart bound
  // ==========================================================================
  // A load restarts from the loaded delay D, and a base A + j * R that clamps
  // restarts from the bound it hit. Only a positive rate reaches the top and
  // only a negative one the bottom. Both are summed as D + d * R' for d = 1
  // to 8 over three clocks, the low and middle parts of the step first, and
  // saturated in the third.
  wire [DW-1:0] restart_base = rate_negative ? {DW{1'b0}} : DELAY_MAX;

  reg [ALT_COUNT*DW-1:0] load_sum_q;
  reg [ALT_COUNT-1:0] load_out_q;
  reg [ALT_COUNT*DW-1:0] restart_sum_q;
  reg [ALT_COUNT-1:0] restart_out_q;

  always @(posedge clk) begin
    load_sum_q[0+:DW]    <= load_value_q;
    load_out_q[0]        <= 1'b0;
    restart_sum_q[0+:DW] <= restart_base;
    restart_out_q[0]     <= 1'b0;
  end

  // High part of each base, with its carried values, shared by every d
  reg [2*HW-1:0] alt_high_q;
  reg [2*HW-1:0] alt_high_inc_q;
  reg [2*HW-1:0] alt_high_dec_q;
  reg [1:0] alt_high_ones_q;
  reg [1:0] alt_high_zero_q;

  genvar d;
  genvar w;
  generate
    for (w = 0; w < 2; w = w + 1) begin : g_alt_high
      wire [HW-1:0] high = (w == 1) ? restart_base[DW-1:SW] : load_value_q[DW-1:SW];

      always @(posedge clk) begin
        alt_high_q[w*HW+:HW]     <= high;
        alt_high_inc_q[w*HW+:HW] <= high + 1'b1;
        alt_high_dec_q[w*HW+:HW] <= high - 1'b1;
        alt_high_ones_q[w]       <= &high;
        alt_high_zero_q[w]       <= ~(|high);
      end
    end

    for (d = 1; d < ALT_COUNT; d = d + 1) begin : g_alt_sum
      wire [SW-1:0] step = restart_steps[(d-1)*SW+:SW];
      wire negative = step[SW-1];

      // w = 0 sums from the loaded delay, w = 1 from the restart bound
      for (w = 0; w < 2; w = w + 1) begin : g_base
        wire [DW-1:0] base = (w == 1) ? restart_base : load_value_q;
        wire unused_base_high = &{1'b0, base[DW-1:SW]};
        reg [SPLIT:0] low_q;
        reg [SPLIT-1:0] low_s2_q;
        reg [MID:0] mid_q;

        always @(posedge clk) begin
          low_q <= {1'b0, base[SPLIT-1:0]} + {1'b0, step[SPLIT-1:0]};
          low_s2_q <= low_q[SPLIT-1:0];
          mid_q <= {1'b0, base[SW-1:SPLIT]} + {1'b0, step[SW-1:SPLIT]}
              + {{MID{1'b0}}, low_q[SPLIT]};
        end

        wire up = mid_q[MID] & ~negative;
        wire down = ~mid_q[MID] & negative;
        wire over = up & alt_high_ones_q[w];
        wire under = down & alt_high_zero_q[w];
        wire [HW-1:0] high_sum = up ? alt_high_inc_q[w*HW+:HW] :
            (down ? alt_high_dec_q[w*HW+:HW] : alt_high_q[w*HW+:HW]);
        wire [DW-1:0] sum = over ? DELAY_MAX :
            (under ? {DW{1'b0}} : {high_sum, mid_q[MID-1:0], low_s2_q});

        if (w == 1) begin : g_restart
          always @(posedge clk) begin
            restart_sum_q[d*DW+:DW] <= sum;
            restart_out_q[d]        <= over | under;
          end
        end else begin : g_load
          always @(posedge clk) begin
            load_sum_q[d*DW+:DW] <= sum;
            load_out_q[d]        <= over | under;
          end
        end
      end
    end

    // alt_q[d] is the value at d samples after the commit sample, alt_out_q[d]
    // its clamp flag for a lane, and loop_out_q[d] the flag for the loop,
    // where a restart always counts as a clamp.
    for (d = 0; d < ALT_COUNT; d = d + 1) begin : g_alt
      always @(posedge clk) begin
        alt_q[d*DW+:DW] <= load_delay_q ? load_sum_q[d*DW+:DW] : restart_sum_q[d*DW+:DW];
        alt_out_q[d]    <= load_delay_q ? load_out_q[d] : restart_out_q[d];
        loop_out_q[d]   <= ~load_delay_q | load_out_q[d];
      end
    end
  endgenerate

endmodule
