// ============================================================================
// hce_cir_stamp.v  Edge fraction divider and timestamp
// ============================================================================

module hce_cir_stamp (
    clk,
    rst_n,
    stamp_start,
    run_words,
    run_t0,
    det_not_found,
    det_edge_at_start,
    det_edge_index,
    det_edge_power,
    det_before_power,
    det_thresh,
    flush,
    stamp_frac,
    stamp_ts
);

  `include "hce_cir_params.vh"

  // verilog_format: off
  localparam P_WIDTH     = HCE_CIR_POWER_WIDTH;
  localparam T_WIDTH     = HCE_CIR_THRESH_WIDTH;
  localparam TAU_WIDTH   = HCE_CIR_TAU_WIDTH;
  localparam FRAC_WIDTH  = HCE_CIR_FRAC_WIDTH;
  localparam TIME_WIDTH  = HCE_CIR_COUNT_WIDTH;
  localparam TIME_LOW    = TIME_WIDTH / 2;
  localparam TIME_HIGH   = TIME_WIDTH - TIME_LOW;
  localparam WORDS_WIDTH = HCE_CIR_WORD_BITS + 1;
  localparam STEP_WIDTH  = 5;
  localparam TRIAL_WIDTH = P_WIDTH + 2;             // 2r and its sign
  localparam TRIAL_LOW   = TRIAL_WIDTH / 2;         // 19
  localparam TRIAL_HIGH  = TRIAL_WIDTH - TRIAL_LOW; // 19
  localparam OPERAND_LOW = P_WIDTH / 2;             // 18
  // Step count in the clocks after stamp_start
  localparam [STEP_WIDTH-1:0] STEP_OPERANDS_LOW  = 1;
  localparam [STEP_WIDTH-1:0] STEP_OPERANDS_HIGH = 2;
  localparam [STEP_WIDTH-1:0] STEP_PREPARE       = 3;
  localparam [STEP_WIDTH-1:0] STEP_FIRST_DIVIDE  = 4;
  localparam [STEP_WIDTH-1:0] STEP_LAST_DIVIDE   = FRAC_WIDTH + 3;           // 19
  localparam [STEP_WIDTH-1:0] STEP_POSITION      = FRAC_WIDTH + 4;           // 20
  localparam [STEP_WIDTH-1:0] STEP_TIME_LOW      = FRAC_WIDTH + 5;           // 21
  localparam [STEP_WIDTH-1:0] STEP_TIME_HIGH     = FRAC_WIDTH + 6;           // 22
  localparam [STEP_WIDTH-1:0] STEP_LOAD          = HCE_CIR_STAMP_FIXED - 1;  // 23
  // verilog_format: on

  input wire clk;
  input wire rst_n;
  input wire stamp_start;
  // P - 1 is formed modulo 2^11, so the top bit of KS is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WORDS_WIDTH-1:0] run_words;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TIME_WIDTH-1:0] run_t0;
  input wire det_not_found;
  input wire det_edge_at_start;
  input wire [TAU_WIDTH-1:0] det_edge_index;
  input wire [P_WIDTH-1:0] det_edge_power;
  input wire [P_WIDTH-1:0] det_before_power;
  // T is below 2^36 whenever an edge was found
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [T_WIDTH-1:0] det_thresh;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire flush;
  output reg [FRAC_WIDTH-1:0] stamp_frac;
  output reg [HCE_CIR_TS_WIDTH-1:0] stamp_ts;

  // ==========================================================================
  // Step counter
  // ==========================================================================
  reg running_q;
  reg [STEP_WIDTH-1:0] step_q;

  wire dividing = running_q && (step_q >= STEP_FIRST_DIVIDE) && (step_q <= STEP_LAST_DIVIDE);
  wire load_results = running_q && (step_q == STEP_LOAD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      step_q    <= {STEP_WIDTH{1'b0}};
    end else if (flush) begin
      running_q <= 1'b0;
      step_q    <= {STEP_WIDTH{1'b0}};
    end else if (stamp_start) begin
      running_q <= 1'b1;
      step_q    <= {{(STEP_WIDTH - 1) {1'b0}}, 1'b1};
    end else if (running_q) begin
      running_q <= !load_results;
      step_q    <= step_q + 1'b1;
    end
  end

  // ==========================================================================
  // Operands
  // ==========================================================================
  // The detector results are taken in the clock of stamp_start and the
  // differences formed over the next two, low halves first, because a 36-bit
  // subtract after the operand registers is built as one borrow chain that
  // misses the clock. With an edge found, p_b < T <= p(tau_e), so the
  // numerator is below the denominator.
  reg [P_WIDTH-1:0] edge_power_q;
  reg [P_WIDTH-1:0] before_power_q;
  reg [P_WIDTH-1:0] thresh_q;
  reg fraction_on_q;
  reg found_q;
  reg [TAU_WIDTH-1:0] edge_index_q;
  reg [P_WIDTH-1:0] remainder_q;
  reg [P_WIDTH-1:0] divisor_q;
  reg [OPERAND_LOW:0] remainder_low_q;
  reg [OPERAND_LOW:0] divisor_low_q;

  always @(posedge clk) begin
    if (stamp_start) begin
      edge_power_q   <= det_edge_power;
      before_power_q <= det_before_power;
      thresh_q       <= det_thresh[P_WIDTH-1:0];
      fraction_on_q  <= !det_not_found && !det_edge_at_start;
      found_q        <= !det_not_found;
      edge_index_q   <= det_edge_index;
    end
    if (running_q && (step_q == STEP_OPERANDS_LOW)) begin
      remainder_low_q <= {1'b0, edge_power_q[OPERAND_LOW-1:0]} - {1'b0, thresh_q[OPERAND_LOW-1:0]};
      divisor_low_q   <= {1'b0, edge_power_q[OPERAND_LOW-1:0]} -
          {1'b0, before_power_q[OPERAND_LOW-1:0]};
    end
    if (running_q && (step_q == STEP_OPERANDS_HIGH)) begin
      divisor_q <= {
        edge_power_q[P_WIDTH-1:OPERAND_LOW] - before_power_q[P_WIDTH-1:OPERAND_LOW] -
            {{(P_WIDTH - OPERAND_LOW - 1) {1'b0}}, divisor_low_q[OPERAND_LOW]},
        divisor_low_q[OPERAND_LOW-1:0]
      };
    end
  end

  // ==========================================================================
  // Restoring division, one quotient bit a clock
  // ==========================================================================
  // Each step forms 2r - d in two halves of 19 bits. The low half of the next
  // step depends on this step only through its outcome, so it is formed for
  // both outcomes into registers of their own, and the next step selects one.
  // A clock then holds one 19-bit borrow chain and its selects, where a
  // 38-bit chain and the restore select would not fit. The candidates must
  // stay in separate registers, or synthesis shares one subtract behind the
  // outcome.
  reg [TRIAL_LOW:0] low_fits_q;
  reg [TRIAL_LOW:0] low_kept_q;
  reg fits_q;
  reg [FRAC_WIDTH-1:0] quotient_q;

  wire [TRIAL_WIDTH-1:0] doubled = {1'b0, remainder_q, 1'b0};
  wire [TRIAL_WIDTH-1:0] divisor_wide = {2'b00, divisor_q};
  wire [TRIAL_LOW:0] divisor_low = {1'b0, divisor_wide[TRIAL_LOW-1:0]};
  wire [TRIAL_LOW:0] trial_low = fits_q ? low_fits_q : low_kept_q;

  wire [TRIAL_HIGH-1:0] trial_high = doubled[TRIAL_WIDTH-1:TRIAL_LOW] -
      divisor_wide[TRIAL_WIDTH-1:TRIAL_LOW] - {{(TRIAL_HIGH - 1) {1'b0}}, trial_low[TRIAL_LOW]};
  wire fits = !trial_high[TRIAL_HIGH-1];

  // A trial that fits is below d, so its top two bits are zero
  wire [P_WIDTH-1:0] remainder_next = fits ? {trial_high[TRIAL_HIGH-3:0], trial_low[TRIAL_LOW-1:0]} :
      doubled[P_WIDTH-1:0];

  // Low half of the next step, from 2r - d or from 2r
  wire [TRIAL_LOW:0] low_fits_next = {1'b0, trial_low[TRIAL_LOW-2:0], 1'b0} - divisor_low;
  wire [TRIAL_LOW:0] low_kept_next = {1'b0, doubled[TRIAL_LOW-2:0], 1'b0} - divisor_low;

  always @(posedge clk) begin
    if (running_q && (step_q == STEP_OPERANDS_HIGH)) begin
      remainder_q <= {
        edge_power_q[P_WIDTH-1:OPERAND_LOW] - thresh_q[P_WIDTH-1:OPERAND_LOW] -
            {{(P_WIDTH - OPERAND_LOW - 1) {1'b0}}, remainder_low_q[OPERAND_LOW]},
        remainder_low_q[OPERAND_LOW-1:0]
      };
    end else if (dividing) begin
      remainder_q <= remainder_next;
    end
    if (running_q && (step_q == STEP_PREPARE)) begin
      low_kept_q <= {1'b0, doubled[TRIAL_LOW-1:0]} - divisor_low;
      fits_q     <= 1'b0;
    end else if (dividing) begin
      low_fits_q <= low_fits_next;
      low_kept_q <= low_kept_next;
      fits_q     <= fits;
      quotient_q <= {quotient_q[FRAC_WIDTH-2:0], fits};
    end
  end

  // ==========================================================================
  // Edge position and timestamp
  // ==========================================================================
  // e = tau_e 2^16 - g modulo P 2^16. A nonzero g borrows one tap, from P - 1
  // when tau_e is zero.
  reg [FRAC_WIDTH-1:0] frac_q;
  reg [FRAC_WIDTH-1:0] position_frac_q;
  reg [TAU_WIDTH-1:0] position_tap_q;
  reg [TIME_LOW:0] time_low_q;
  reg [TIME_HIGH-1:0] time_high_q;

  wire [FRAC_WIDTH-1:0] fraction = fraction_on_q ? quotient_q : {FRAC_WIDTH{1'b0}};
  wire borrow = (fraction != {FRAC_WIDTH{1'b0}});
  wire [TAU_WIDTH-1:0] last_tap = {run_words[WORDS_WIDTH-2:0] - 1'b1, 2'b11};
  wire [TAU_WIDTH-1:0] tap_before = (edge_index_q == {TAU_WIDTH{1'b0}}) ? last_tap :
      edge_index_q - 1'b1;

  always @(posedge clk) begin
    if (running_q && (step_q == STEP_POSITION)) begin
      frac_q          <= fraction;
      position_frac_q <= {FRAC_WIDTH{1'b0}} - fraction;
      position_tap_q  <= borrow ? tap_before : edge_index_q;
    end
    if (running_q && (step_q == STEP_TIME_LOW)) begin
      time_low_q <= {1'b0, run_t0[TIME_LOW-1:0]} +
          {{(TIME_LOW + 1 - TAU_WIDTH) {1'b0}}, position_tap_q};
    end
    if (running_q && (step_q == STEP_TIME_HIGH)) begin
      time_high_q <= run_t0[TIME_WIDTH-1:TIME_LOW] +
          {{(TIME_HIGH - 1) {1'b0}}, time_low_q[TIME_LOW]};
    end
  end

  // ==========================================================================
  // Results, all in clock c4
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_frac <= {FRAC_WIDTH{1'b0}};
      stamp_ts   <= {HCE_CIR_TS_WIDTH{1'b0}};
    end else if (load_results && !flush) begin
      stamp_frac <= frac_q;
      stamp_ts   <= found_q ? {time_high_q, time_low_q[TIME_LOW-1:0], position_frac_q} :
          {HCE_CIR_TS_WIDTH{1'b0}};
    end
  end

endmodule
