// ============================================================================
// hce_cir_corr_lane.v  Ternary transposed correlator of one lane
// ============================================================================

module hce_cir_corr_lane (
    clk,
    x,
    tap_nonzero,
    tap_negative,
    h
);

  `include "hce_cir_params.vh"

  localparam X_WIDTH = 2 * HCE_CIR_ACC_WIDTH;
  localparam H_WIDTH = 2 * HCE_CIR_H_WIDTH;
  localparam EXTEND = HCE_CIR_H_WIDTH - HCE_CIR_ACC_WIDTH;

  // Taps served by one copy of the input word
  localparam COPY_TAPS = 16;
  localparam COPIES = (HCE_CIR_TAPS + COPY_TAPS - 1) / COPY_TAPS;

  input wire clk;
  input wire [X_WIDTH-1:0] x;
  input wire [HCE_CIR_TAPS-1:0] tap_nonzero;
  input wire [HCE_CIR_TAPS-1:0] tap_negative;
  output wire [H_WIDTH-1:0] h;

  // --------------------------------------------------------------------------
  // Input and code copies
  // --------------------------------------------------------------------------
  // Every input bit feeds all 127 taps, so it is registered in one copy per
  // 16 taps. The copies carry the keep attribute, or synthesis joins them
  // into one register again. The code is copied in each lane for the same
  // reason, as its bits are shared by the four lanes.
  (* keep *)reg [HCE_CIR_TAPS-1:0] nonzero_q;
  (* keep *)reg [HCE_CIR_TAPS-1:0] negative_q;

  always @(posedge clk) begin
    nonzero_q  <= tap_nonzero;
    negative_q <= tap_negative;
  end

  wire [COPIES*X_WIDTH-1:0] x_copies;

  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : gen_copy
      (* keep *) reg [X_WIDTH-1:0] x_copy_q;

      always @(posedge clk) x_copy_q <= x;

      assign x_copies[copy*X_WIDTH+:X_WIDTH] = x_copy_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Tap addends
  // --------------------------------------------------------------------------
  // A tap adds x, the complement of x with a carry in, or zero.
  wire [HCE_CIR_TAPS*HCE_CIR_H_WIDTH-1:0] addend_i;
  wire [HCE_CIR_TAPS*HCE_CIR_H_WIDTH-1:0] addend_q;

  genvar tap;
  generate
    for (tap = 0; tap < HCE_CIR_TAPS; tap = tap + 1) begin : gen_addend
      localparam COPY = tap / COPY_TAPS;

      wire [X_WIDTH-1:0] x_tap = x_copies[COPY*X_WIDTH+:X_WIDTH];
      wire [X_WIDTH-1:0] x_sel = (x_tap ^ {X_WIDTH{negative_q[tap]}}) & {X_WIDTH{nonzero_q[tap]}};
      wire [HCE_CIR_ACC_WIDTH-1:0] sel_i = x_sel[HCE_CIR_ACC_WIDTH-1:0];
      wire [HCE_CIR_ACC_WIDTH-1:0] sel_q = x_sel[X_WIDTH-1:HCE_CIR_ACC_WIDTH];

      assign addend_i[tap*HCE_CIR_H_WIDTH+:HCE_CIR_H_WIDTH] = {
        {EXTEND{sel_i[HCE_CIR_ACC_WIDTH-1]}}, sel_i
      };
      assign addend_q[tap*HCE_CIR_H_WIDTH+:HCE_CIR_H_WIDTH] = {
        {EXTEND{sel_q[HCE_CIR_ACC_WIDTH-1]}}, sel_q
      };
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Partial sum chain
  // --------------------------------------------------------------------------
  reg     [HCE_CIR_H_WIDTH-1:0] sum_i_q[0:HCE_CIR_TAPS-1];
  reg     [HCE_CIR_H_WIDTH-1:0] sum_q_q[0:HCE_CIR_TAPS-1];
  integer                       stage;

  always @(posedge clk) begin
    sum_i_q[0] <= addend_i[0+:HCE_CIR_H_WIDTH] + {{(HCE_CIR_H_WIDTH - 1) {1'b0}}, negative_q[0]};
    sum_q_q[0] <= addend_q[0+:HCE_CIR_H_WIDTH] + {{(HCE_CIR_H_WIDTH - 1) {1'b0}}, negative_q[0]};
    for (stage = 1; stage < HCE_CIR_TAPS; stage = stage + 1) begin
      sum_i_q[stage] <= sum_i_q[stage-1] + addend_i[stage*HCE_CIR_H_WIDTH+:HCE_CIR_H_WIDTH] +
          {{(HCE_CIR_H_WIDTH - 1) {1'b0}}, negative_q[stage]};
      sum_q_q[stage] <= sum_q_q[stage-1] + addend_q[stage*HCE_CIR_H_WIDTH+:HCE_CIR_H_WIDTH] +
          {{(HCE_CIR_H_WIDTH - 1) {1'b0}}, negative_q[stage]};
    end
  end

  assign h = {sum_q_q[HCE_CIR_TAPS-1], sum_i_q[HCE_CIR_TAPS-1]};

endmodule
