// ============================================================================
// hce_regs_timebase.v  Sample counter and trigger time capture
// ============================================================================

module hce_regs_timebase #(
    parameter LOW_WIDTH = 32
) (
    clk,
    rst_n,
    trigger,
    regs_count,
    regs_trig,
    regs_trig_time
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HIGH_WIDTH = HCE_COUNT_WIDTH - LOW_WIDTH;
  localparam [LOW_WIDTH-1:0] STEP = HCE_LANES;
  localparam [LOW_WIDTH-1:0] LO_LAST = {LOW_WIDTH{1'b1}} - STEP + 1;
  localparam [LOW_WIDTH-1:0] LO_BEFORE_LAST = LO_LAST - STEP;

  // The synchronizer adds two clocks, so the lagging count starts two clocks
  // behind the sample count.
  localparam [HCE_COUNT_WIDTH-1:0] LAG_RESET = {HCE_COUNT_WIDTH{1'b0}} - 2 * HCE_LANES;

  input wire clk;
  input wire rst_n;
  input wire trigger;
  output wire [HCE_COUNT_WIDTH-1:0] regs_count;
  output reg regs_trig;
  output reg [HCE_COUNT_WIDTH-1:0] regs_trig_time;

  // ---------------------------------------------------------------------------
  // Sample count
  // ---------------------------------------------------------------------------
  // The low and high parts add separately. The carry into the high part is
  // predicted one clock ahead from the low part, so no add spans more than
  // 32 bits.
  reg [ LOW_WIDTH-1:0] count_lo_q;
  reg [HIGH_WIDTH-1:0] count_hi_q;
  reg                  count_carry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_lo_q    <= {LOW_WIDTH{1'b0}};
      count_hi_q    <= {HIGH_WIDTH{1'b0}};
      count_carry_q <= 1'b0;
    end else begin
      count_lo_q    <= count_lo_q + STEP;
      count_hi_q    <= count_hi_q + {{(HIGH_WIDTH - 1) {1'b0}}, count_carry_q};
      count_carry_q <= (count_lo_q == LO_BEFORE_LAST);
    end
  end

  assign regs_count = {count_hi_q, count_lo_q};

  // ---------------------------------------------------------------------------
  // Lagging count
  // ---------------------------------------------------------------------------
  reg [ LOW_WIDTH-1:0] lag_lo_q;
  reg [HIGH_WIDTH-1:0] lag_hi_q;
  reg                  lag_carry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_lo_q    <= LAG_RESET[LOW_WIDTH-1:0];
      lag_hi_q    <= LAG_RESET[HCE_COUNT_WIDTH-1:LOW_WIDTH];
      lag_carry_q <= (LAG_RESET[LOW_WIDTH-1:0] == LO_LAST);
    end else begin
      lag_lo_q    <= lag_lo_q + STEP;
      lag_hi_q    <= lag_hi_q + {{(HIGH_WIDTH - 1) {1'b0}}, lag_carry_q};
      lag_carry_q <= (lag_lo_q == LO_BEFORE_LAST);
    end
  end

  // ---------------------------------------------------------------------------
  // Trigger edge
  // ---------------------------------------------------------------------------
  // The synchronizer and the edge register reset high, so a trigger held
  // high through reset is not taken as an edge.
  wire trig_sync;
  reg  trig_prev_q;

  hce_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_trig_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(trigger),
      .sync_out(trig_sync)
  );

  wire trig_rise = trig_sync & ~trig_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_prev_q    <= 1'b1;
      regs_trig      <= 1'b0;
      regs_trig_time <= {HCE_COUNT_WIDTH{1'b0}};
    end else begin
      trig_prev_q <= trig_sync;
      regs_trig   <= trig_rise;
      if (trig_rise) begin
        regs_trig_time <= {lag_hi_q, lag_lo_q};
      end
    end
  end

endmodule
