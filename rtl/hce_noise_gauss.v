// ============================================================================
// hce_noise_gauss.v  Combined value to Gaussian magnitude and sign
// ============================================================================

module hce_noise_gauss (
    clk,
    lcg,
    mrg,
    magnitude,
    sign
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_noise_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam U_WIDTH     = 63;
  localparam LZ_WIDTH    = 6;
  localparam SEG_BITS    = HCE_NOISE_SEGMENT_BITS;
  localparam POS_BITS    = HCE_NOISE_POSITION_BITS;
  localparam TT_WIDTH    = POS_BITS + 1;
  localparam C0_WIDTH    = HCE_NOISE_C0_WIDTH;
  localparam C1_WIDTH    = HCE_NOISE_C1_WIDTH;
  localparam C2_WIDTH    = HCE_NOISE_C2_WIDTH;
  localparam ENTRY_WIDTH = HCE_NOISE_ENTRY_WIDTH;
  localparam PART        = TT_WIDTH / 2;
  localparam H_WIDTH     = C2_WIDTH + TT_WIDTH + 1;
  localparam H_KEEP      = H_WIDTH - HCE_NOISE_H_SHIFT;
  localparam Q_WIDTH     = C1_WIDTH + TT_WIDTH + 1;
  localparam HT_WIDTH    = H_KEEP + TT_WIDTH + 1;
  localparam FLOOR       = HCE_NOISE_Y_SHIFT;
  localparam Y_WIDTH     = C0_WIDTH + 2;
  localparam HALF        = 16;
  localparam G_WIDTH     = HCE_NOISE_G_WIDTH;
  // verilog_format: on

  input wire clk;
  input wire [63:0] lcg;
  input wire [30:0] mrg;
  output reg [G_WIDTH-1:0] magnitude;
  output reg sign;

  // Leading zeros by bytes of U with a one appended, so U = 0 gives 63. The
  // count is a byte choice and a count inside the byte rather than a 63-deep
  // priority chain, to fit one clock.
  function [LZ_WIDTH-1:0] leading_zeros;
    input [U_WIDTH-1:0] word;
    reg [U_WIDTH:0] padded;
    reg [2:0] top_byte;
    reg [2:0] inner;
    reg [7:0] byte_value;
    integer index;
    begin
      padded   = {word, 1'b1};
      top_byte = 3'd0;
      for (index = 0; index < 8; index = index + 1) begin
        if (padded[8*index+:8] != 8'd0) top_byte = 3'd7 - index[2:0];
      end
      byte_value = padded[8*(7-top_byte)+:8];
      inner = 3'd0;
      for (index = 0; index < 8; index = index + 1) begin
        if (byte_value[index]) inner = 3'd7 - index[2:0];
      end
      leading_zeros = {top_byte, inner};
    end
  endfunction

  // ==========================================================================
  // Stage 1: Z = X + Y 2^32
  // ==========================================================================
  // The 32-bit add is a carry select on two 16-bit halves to fit one clock.
  wire [31:0] x_high = lcg[63:32];
  wire [HALF:0] z_low = {1'b0, x_high[HALF-1:0]} + {1'b0, mrg[HALF-1:0]};
  wire [HALF-1:0] z_high_0 = x_high[31:HALF] + {1'b0, mrg[30:HALF]};
  wire [HALF-1:0] z_high_1 = x_high[31:HALF] + {1'b0, mrg[30:HALF]} + 1'b1;

  reg [63:0] z_s1;

  always @(posedge clk) begin
    z_s1 <= {z_low[HALF] ? z_high_1 : z_high_0, z_low[HALF-1:0], lcg[31:0]};
  end

  // ==========================================================================
  // Stage 2: leading zeros of U and the bits below the leading one
  // ==========================================================================
  // Only the segment and position bits are kept, the rest of U is dropped.
  wire [U_WIDTH-1:0] u = z_s1[U_WIDTH-1:0];
  wire [LZ_WIDTH-1:0] zeros = leading_zeros(u);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [U_WIDTH-1:0] aligned = u << zeros;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [LZ_WIDTH-1:0] zeros_s2;
  reg [SEG_BITS-1:0] segment_s2;
  reg [POS_BITS-1:0] position_s2;
  reg sign_s2;

  always @(posedge clk) begin
    zeros_s2    <= zeros;
    segment_s2  <= aligned[U_WIDTH-2-:SEG_BITS];
    position_s2 <= aligned[U_WIDTH-2-SEG_BITS-:POS_BITS];
    sign_s2     <= z_s1[63];
  end

  // ==========================================================================
  // Stage 3: table entry
  // ==========================================================================
  wire [LZ_WIDTH+SEG_BITS-1:0] address = {zeros_s2, segment_s2};
  wire [ENTRY_WIDTH-1:0] entry = HCE_NOISE_TABLE[address*ENTRY_WIDTH+:ENTRY_WIDTH];

  reg [C0_WIDTH-1:0] c0_s3;
  reg signed [C1_WIDTH-1:0] c1_s3;
  reg signed [C2_WIDTH-1:0] c2_s3;
  reg [TT_WIDTH-1:0] tt_s3;
  reg sign_s3;

  always @(posedge clk) begin
    c0_s3   <= entry[C0_WIDTH-1:0];
    c1_s3   <= entry[C0_WIDTH+:C1_WIDTH];
    c2_s3   <= entry[C0_WIDTH+C1_WIDTH+:C2_WIDTH];
    tt_s3   <= {position_s2, 1'b1};
    sign_s3 <= sign_s2;
  end

  // ==========================================================================
  // Stage 4: partial products of C2 tt and C1 tt
  // ==========================================================================
  // r tt is formed as C1 tt + h tt, so C1 tt is taken beside C2 tt and the
  // add r = C1 + h is never made. Each product is split at tt bit 8.
  wire signed [PART:0] tt_low = {1'b0, tt_s3[PART-1:0]};
  wire signed [PART:0] tt_high = {1'b0, tt_s3[TT_WIDTH-1:PART]};

  reg signed [C2_WIDTH+PART:0] c2_low_s4;
  reg signed [C2_WIDTH+PART:0] c2_high_s4;
  reg signed [C1_WIDTH+PART:0] c1_low_s4;
  reg signed [C1_WIDTH+PART:0] c1_high_s4;
  reg [C0_WIDTH-1:0] c0_s4;
  reg [TT_WIDTH-1:0] tt_s4;
  reg sign_s4;

  always @(posedge clk) begin
    c2_low_s4  <= c2_s3 * tt_low;
    c2_high_s4 <= c2_s3 * tt_high;
    c1_low_s4  <= c1_s3 * tt_low;
    c1_high_s4 <= c1_s3 * tt_high;
    c0_s4      <= c0_s3;
    tt_s4      <= tt_s3;
    sign_s4    <= sign_s3;
  end

  // ==========================================================================
  // Stage 5: h = floor(C2 tt / 2^16) and C1 tt
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire [H_WIDTH-1:0] c2_tt = {c2_high_s4, {PART{1'b0}}} + {{PART{c2_low_s4[C2_WIDTH+PART]}}, c2_low_s4};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [Q_WIDTH-1:0] c1_tt = {c1_high_s4, {PART{1'b0}}} + {{PART{c1_low_s4[C1_WIDTH+PART]}}, c1_low_s4};

  reg signed [H_KEEP-1:0] h_s5;
  reg [Q_WIDTH-1:0] c1_tt_s5;
  reg [C0_WIDTH-1:0] c0_s5;
  reg [TT_WIDTH-1:0] tt_s5;
  reg sign_s5;

  always @(posedge clk) begin
    h_s5     <= c2_tt[H_WIDTH-1:HCE_NOISE_H_SHIFT];
    c1_tt_s5 <= c1_tt;
    c0_s5    <= c0_s4;
    tt_s5    <= tt_s4;
    sign_s5  <= sign_s4;
  end

  // ==========================================================================
  // Stage 6: partial products of h tt, and C0 2^14 + C1 tt
  // ==========================================================================
  // The sum with C0 keeps the bits below 2^14 apart, so its add starts at
  // bit 14.
  wire signed [PART:0] tt5_low = {1'b0, tt_s5[PART-1:0]};
  wire signed [PART:0] tt5_high = {1'b0, tt_s5[TT_WIDTH-1:PART]};

  wire [Y_WIDTH-1:0] base_high = {{(Y_WIDTH - C0_WIDTH) {1'b0}}, c0_s5} +
      {{(Y_WIDTH - Q_WIDTH + FLOOR) {c1_tt_s5[Q_WIDTH-1]}}, c1_tt_s5[Q_WIDTH-1:FLOOR]};

  reg signed [H_KEEP+PART:0] h_low_s6;
  reg signed [H_KEEP+PART:0] h_high_s6;
  reg [Y_WIDTH-1:0] base_high_s6;
  reg [FLOOR-1:0] base_low_s6;
  reg sign_s6;

  always @(posedge clk) begin
    h_low_s6     <= h_s5 * tt5_low;
    h_high_s6    <= h_s5 * tt5_high;
    base_high_s6 <= base_high;
    base_low_s6  <= c1_tt_s5[FLOOR-1:0];
    sign_s6      <= sign_s5;
  end

  // ==========================================================================
  // Stage 7: h tt, and the carry out of the bits below 2^14
  // ==========================================================================
  wire [HT_WIDTH-1:0] h_tt = {h_high_s6, {PART{1'b0}}} + {{PART{h_low_s6[H_KEEP+PART]}}, h_low_s6};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FLOOR:0] below = {1'b0, base_low_s6} + {1'b0, h_tt[FLOOR-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [HT_WIDTH-FLOOR-1:0] h_tt_high_s7;
  reg below_carry_s7;
  reg [Y_WIDTH-1:0] base_high_s7;
  reg sign_s7;

  always @(posedge clk) begin
    h_tt_high_s7   <= h_tt[HT_WIDTH-1:FLOOR];
    below_carry_s7 <= below[FLOOR];
    base_high_s7   <= base_high_s6;
    sign_s7        <= sign_s6;
  end

  // ==========================================================================
  // Stage 8: y = C0 + floor(r tt / 2^14) and G = y / 2^4
  // ==========================================================================
  // The generator checks that y lies in 0 to 2^24 - 1, so the top bits of
  // the sum and the bits below the G point are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [Y_WIDTH-1:0] y = base_high_s7 +
      {{(Y_WIDTH - HT_WIDTH + FLOOR) {h_tt_high_s7[HT_WIDTH-FLOOR-1]}}, h_tt_high_s7} +
      {{(Y_WIDTH - 1) {1'b0}}, below_carry_s7};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    magnitude <= y[HCE_NOISE_G_SHIFT+:G_WIDTH];
    sign      <= sign_s7;
  end

endmodule
