// ============================================================================
// hce_cir_corr_chain.v  Ternary transposed correlator of one lane part
// ============================================================================

module hce_cir_corr_chain (
    clk,
    x,
    tap_nonzero,
    tap_negative,
    h
);

  `include "hce_cir_params.vh"

  localparam HALF = HCE_CIR_H_WIDTH / 2;
  localparam X_HIGH = HCE_CIR_ACC_WIDTH - HALF;
  localparam EXTEND = HALF - X_HIGH;

  // Taps served by one copy of the input
  localparam COPY_TAPS = 16;
  localparam COPIES = (HCE_CIR_TAPS + COPY_TAPS - 1) / COPY_TAPS;

  input wire clk;
  input wire [HCE_CIR_ACC_WIDTH-1:0] x;
  input wire [HCE_CIR_TAPS-1:0] tap_nonzero;
  input wire [HCE_CIR_TAPS-1:0] tap_negative;
  output wire [HCE_CIR_H_WIDTH-1:0] h;

  // --------------------------------------------------------------------------
  // Input and code copies
  // --------------------------------------------------------------------------
  // Every input bit feeds all 127 taps, so it is registered in one copy per
  // 16 taps, and the code in one copy per chain. The copies carry the keep
  // attribute, or synthesis joins them into one register again.
  (* keep *)reg [HCE_CIR_TAPS-1:0] nonzero_q;
  (* keep *)reg [HCE_CIR_TAPS-1:0] negative_q;

  always @(posedge clk) begin
    nonzero_q  <= tap_nonzero;
    negative_q <= tap_negative;
  end

  wire [  COPIES*HALF-1:0] x_low_copies;
  wire [COPIES*X_HIGH-1:0] x_high_late;

  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : gen_copy
      (* keep *)reg [HCE_CIR_ACC_WIDTH-1:0] x_copy_q;
      (* keep *)reg [           X_HIGH-1:0] x_late_q;

      always @(posedge clk) begin
        x_copy_q <= x;
        x_late_q <= x_copy_q[HCE_CIR_ACC_WIDTH-1:HALF];
      end

      assign x_low_copies[copy*HALF+:HALF] = x_copy_q[HALF-1:0];
      assign x_high_late[copy*X_HIGH+:X_HIGH] = x_late_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Tap addends
  // --------------------------------------------------------------------------
  // A tap adds x, the complement of x with a carry in, or zero. The high half
  // of the addend is formed a clock after the low half, from the late copy.
  wire [HCE_CIR_TAPS*HALF-1:0] addend_low;
  wire [HCE_CIR_TAPS*HALF-1:0] addend_high;

  genvar tap;
  generate
    for (tap = 0; tap < HCE_CIR_TAPS; tap = tap + 1) begin : gen_addend
      localparam COPY = tap / COPY_TAPS;

      wire [  HALF-1:0] x_low = x_low_copies[COPY*HALF+:HALF];
      wire [X_HIGH-1:0] x_high = x_high_late[COPY*X_HIGH+:X_HIGH];
      wire [  HALF-1:0] low = (x_low ^ {HALF{negative_q[tap]}}) & {HALF{nonzero_q[tap]}};
      wire [X_HIGH-1:0] high = (x_high ^ {X_HIGH{negative_q[tap]}}) & {X_HIGH{nonzero_q[tap]}};

      assign addend_low[tap*HALF+:HALF]  = low;
      assign addend_high[tap*HALF+:HALF] = {{EXTEND{high[X_HIGH-1]}}, high};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Partial sum chain
  // --------------------------------------------------------------------------
  // Each 32-bit partial sum is added as two 16-bit halves. The carry out of
  // the low half is registered and taken by the high half of the same tap a
  // clock later, so the high halves run one clock behind the low halves and
  // no add is longer than 16 bits. The code is constant through a run, so
  // the high half reads the code register a clock after the low half.
  reg     [        HALF-1:0] low_q      [0:HCE_CIR_TAPS-1];
  reg     [        HALF-1:0] high_q     [0:HCE_CIR_TAPS-1];
  reg     [HCE_CIR_TAPS-1:0] carry_q;
  reg     [        HALF-1:0] low_late_q;
  integer                    stage;

  always @(posedge clk) begin
    {carry_q[0], low_q[0]} <= {1'b0, addend_low[0+:HALF]} + {{HALF{1'b0}}, negative_q[0]};
    high_q[0] <= addend_high[0+:HALF] + {{(HALF - 1) {1'b0}}, carry_q[0]};
    for (stage = 1; stage < HCE_CIR_TAPS; stage = stage + 1) begin
      {carry_q[stage], low_q[stage]} <= {1'b0, low_q[stage-1]} +
          {1'b0, addend_low[stage*HALF+:HALF]} + {{HALF{1'b0}}, negative_q[stage]};
      high_q[stage] <= high_q[stage-1] + addend_high[stage*HALF+:HALF] +
          {{(HALF - 1) {1'b0}}, carry_q[stage]};
    end
    low_late_q <= low_q[HCE_CIR_TAPS-1];
  end

  assign h = {high_q[HCE_CIR_TAPS-1], low_late_q};

endmodule
