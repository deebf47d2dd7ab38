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
  localparam INNER_WIDTH = 3;
  localparam SEG_BITS    = HCE_NOISE_SEGMENT_BITS;
  localparam POS_BITS    = HCE_NOISE_POSITION_BITS;
  localparam TT_WIDTH    = POS_BITS + 1;
  localparam C0_WIDTH    = HCE_NOISE_C0_WIDTH;
  localparam C1_WIDTH    = HCE_NOISE_C1_WIDTH;
  localparam C2_WIDTH    = HCE_NOISE_C2_WIDTH;
  localparam ENTRY_WIDTH = HCE_NOISE_ENTRY_WIDTH;
  localparam TERMS       = 6;
  localparam H_WIDTH     = C2_WIDTH + TT_WIDTH + 1;
  localparam H_KEEP      = H_WIDTH - HCE_NOISE_H_SHIFT;
  localparam Q_WIDTH     = C1_WIDTH + TT_WIDTH + 1;
  localparam FLOOR       = HCE_NOISE_Y_SHIFT;
  localparam Y_WIDTH     = C0_WIDTH + 2;
  localparam BASE_WIDTH  = Y_WIDTH + FLOOR;
  localparam HALF        = 16;
  localparam G_WIDTH     = HCE_NOISE_G_WIDTH;
  localparam BYTES       = 8;
  localparam HIGH_BYTES  = 2;
  localparam LOW_BYTES   = BYTES - HIGH_BYTES;
  localparam HIGH_BITS   = 8 * HIGH_BYTES;
  localparam LOW_BITS    = 8 * LOW_BYTES;
  localparam KEPT_BITS   = SEG_BITS + POS_BITS;
  localparam WINDOW_LOW  = KEPT_BITS + 1;
  localparam WINDOW_BITS = KEPT_BITS + 7;   // kept bits below any leading one of a byte
  // verilog_format: on

  input wire clk;
  input wire [63:0] lcg;
  input wire [30:0] mrg;
  output reg [G_WIDTH-1:0] magnitude;
  output reg sign;

  // Leading zeros inside one byte, 0 for a zero byte
  function [INNER_WIDTH-1:0] byte_zeros;
    input [7:0] byte_value;
    reg [INNER_WIDTH-1:0] inner;
    integer index;
    begin
      inner = 3'd0;
      for (index = 0; index < 8; index = index + 1) begin
        if (byte_value[index]) inner = 3'd7 - index[2:0];
      end
      byte_zeros = inner;
    end
  endfunction

  // ==========================================================================
  // Stage 1: Z = X + Y 2^32, byte flags and leading zeros of each byte
  // ==========================================================================
  // The 32-bit add is a carry select on two 16-bit halves. The choice is
  // registered and made in stage 2, so that the synthesis cannot merge the
  // halves back into one carry chain. U with a one appended is searched as 8
  // bytes, so U = 0 gives 63 leading zeros, and the two top bytes are searched
  // for both upper halves.
  wire [31:0] x_high = lcg[63:32];
  wire [HALF:0] z_low = {1'b0, x_high[HALF-1:0]} + {1'b0, mrg[HALF-1:0]};
  wire [HALF-1:0] z_high_0 = x_high[31:HALF] + {1'b0, mrg[30:HALF]};
  wire [HALF-1:0] z_high_1 = x_high[31:HALF] + {1'b0, mrg[30:HALF]} + 1'b1;

  wire [LOW_BITS-1:0] low_padded = {z_low[HALF-2:0], lcg[31:0], 1'b1};
  wire [HIGH_BITS-1:0] high_padded_0 = {z_high_0[HALF-2:0], z_low[HALF-1]};
  wire [HIGH_BITS-1:0] high_padded_1 = {z_high_1[HALF-2:0], z_low[HALF-1]};

  reg [HIGH_BYTES-1:0] high_flags_0;
  reg [HIGH_BYTES-1:0] high_flags_1;
  reg [INNER_WIDTH*HIGH_BYTES-1:0] high_zeros_0;
  reg [INNER_WIDTH*HIGH_BYTES-1:0] high_zeros_1;
  reg [LOW_BYTES-1:0] low_flags;
  reg [INNER_WIDTH*LOW_BYTES-1:0] low_zeros;
  integer search_byte;

  always @(*) begin
    for (search_byte = 0; search_byte < HIGH_BYTES; search_byte = search_byte + 1) begin
      high_flags_0[search_byte] = |high_padded_0[8*search_byte+:8];
      high_flags_1[search_byte] = |high_padded_1[8*search_byte+:8];
      high_zeros_0[INNER_WIDTH*search_byte+:INNER_WIDTH] =
          byte_zeros(high_padded_0[8*search_byte+:8]);
      high_zeros_1[INNER_WIDTH*search_byte+:INNER_WIDTH] =
          byte_zeros(high_padded_1[8*search_byte+:8]);
    end
    for (search_byte = 0; search_byte < LOW_BYTES; search_byte = search_byte + 1) begin
      low_flags[search_byte] = |low_padded[8*search_byte+:8];
      low_zeros[INNER_WIDTH*search_byte+:INNER_WIDTH] = byte_zeros(low_padded[8*search_byte+:8]);
    end
  end

  reg [HALF-1:0] z_high_0_s1;
  reg [HALF-1:0] z_high_1_s1;
  reg z_carry_s1;
  reg [HALF+31:0] z_low_s1;
  reg [HIGH_BYTES-1:0] high_flags_0_s1;
  reg [HIGH_BYTES-1:0] high_flags_1_s1;
  reg [INNER_WIDTH*HIGH_BYTES-1:0] high_zeros_0_s1;
  reg [INNER_WIDTH*HIGH_BYTES-1:0] high_zeros_1_s1;
  reg [LOW_BYTES-1:0] low_flags_s1;
  reg [INNER_WIDTH*LOW_BYTES-1:0] low_zeros_s1;

  always @(posedge clk) begin
    z_high_0_s1     <= z_high_0;
    z_high_1_s1     <= z_high_1;
    z_carry_s1      <= z_low[HALF];
    z_low_s1        <= {z_low[HALF-1:0], lcg[31:0]};
    high_flags_0_s1 <= high_flags_0;
    high_flags_1_s1 <= high_flags_1;
    high_zeros_0_s1 <= high_zeros_0;
    high_zeros_1_s1 <= high_zeros_1;
    low_flags_s1    <= low_flags;
    low_zeros_s1    <= low_zeros;
  end

  // ==========================================================================
  // Stage 2: leading zeros of U and the bits below the leading one
  // ==========================================================================
  // The bits below the leading one are taken from a window of the first
  // non-zero byte, which is then shifted by the zeros inside that byte. Only
  // the segment and position bits are kept, the rest of U is dropped.
  wire [63:0] z = {z_carry_s1 ? z_high_1_s1 : z_high_0_s1, z_low_s1};
  wire [U_WIDTH-1:0] u = z[U_WIDTH-1:0];
  wire [BYTES-1:0] flags = {z_carry_s1 ? high_flags_1_s1 : high_flags_0_s1, low_flags_s1};
  wire [INNER_WIDTH*BYTES-1:0] inner_zeros = {
    z_carry_s1 ? high_zeros_1_s1 : high_zeros_0_s1, low_zeros_s1
  };
  wire [U_WIDTH+WINDOW_LOW-1:0] u_extended = {u, {WINDOW_LOW{1'b0}}};

  reg [BYTES-1:0] first;
  reg [INNER_WIDTH-1:0] top_byte;
  reg [INNER_WIDTH-1:0] first_zeros;
  reg [WINDOW_BITS-1:0] window;
  integer pick_byte;

  always @(*) begin
    top_byte = {INNER_WIDTH{1'b0}};
    first_zeros = {INNER_WIDTH{1'b0}};
    window = {WINDOW_BITS{1'b0}};
    for (pick_byte = 0; pick_byte < BYTES; pick_byte = pick_byte + 1) begin
      first[pick_byte] = flags[pick_byte] & ~|(flags >> (pick_byte + 1));
      top_byte = top_byte | ({INNER_WIDTH{first[pick_byte]}} & (3'd7 - pick_byte[2:0]));
      first_zeros = first_zeros |
          ({INNER_WIDTH{first[pick_byte]}} & inner_zeros[INNER_WIDTH*pick_byte+:INNER_WIDTH]);
      window = window | ({WINDOW_BITS{first[pick_byte]}} & u_extended[8*pick_byte+:WINDOW_BITS]);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [WINDOW_BITS-1:0] aligned = window << first_zeros;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [LZ_WIDTH-1:0] zeros_s2;
  reg [SEG_BITS-1:0] segment_s2;
  reg [POS_BITS-1:0] position_s2;
  reg sign_s2;

  always @(posedge clk) begin
    zeros_s2    <= {top_byte, first_zeros};
    segment_s2  <= aligned[WINDOW_BITS-1-:SEG_BITS];
    position_s2 <= aligned[WINDOW_BITS-1-SEG_BITS-:POS_BITS];
    sign_s2     <= z[63];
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
  // Stage 4: rows of C2 tt and C1 tt, carry-save reduction to 6
  // ==========================================================================
  // r tt is formed as C1 tt + h tt, so C1 tt is taken beside C2 tt and the
  // add r = C1 + h is never made.
  wire [TERMS*H_WIDTH-1:0] c2_terms;
  wire [TERMS*Q_WIDTH-1:0] c1_terms;

  hce_noise_product #(
      .A_WIDTH(C2_WIDTH),
      .B_WIDTH(TT_WIDTH),
      .WIDTH  (H_WIDTH),
      .OUTPUTS(TERMS)
  ) u_c2_tt (
      .a   (c2_s3),
      .b   (tt_s3),
      .sums(c2_terms)
  );

  hce_noise_product #(
      .A_WIDTH(C1_WIDTH),
      .B_WIDTH(TT_WIDTH),
      .WIDTH  (Q_WIDTH),
      .OUTPUTS(TERMS)
  ) u_c1_tt (
      .a   (c1_s3),
      .b   (tt_s3),
      .sums(c1_terms)
  );

  reg [TERMS*H_WIDTH-1:0] c2_terms_s4;
  reg [TERMS*Q_WIDTH-1:0] c1_terms_s4;
  reg [C0_WIDTH-1:0] c0_s4;
  reg [TT_WIDTH-1:0] tt_s4;
  reg sign_s4;

  always @(posedge clk) begin
    c2_terms_s4 <= c2_terms;
    c1_terms_s4 <= c1_terms;
    c0_s4       <= c0_s3;
    tt_s4       <= tt_s3;
    sign_s4     <= sign_s3;
  end

  // ==========================================================================
  // Stage 5: carry-save reduction of C2 tt and C1 tt to 2
  // ==========================================================================
  wire [2*H_WIDTH-1:0] c2_pair;
  wire [2*Q_WIDTH-1:0] c1_pair;

  hce_csa #(
      .WIDTH     (H_WIDTH),
      .INPUTS    (TERMS),
      .OUTPUTS   (2),
      .END_AROUND(0)
  ) u_c2_csa (
      .terms(c2_terms_s4),
      .sums (c2_pair)
  );

  hce_csa #(
      .WIDTH     (Q_WIDTH),
      .INPUTS    (TERMS),
      .OUTPUTS   (2),
      .END_AROUND(0)
  ) u_c1_csa (
      .terms(c1_terms_s4),
      .sums (c1_pair)
  );

  reg [2*H_WIDTH-1:0] c2_pair_s5;
  reg [2*Q_WIDTH-1:0] c1_pair_s5;
  reg [C0_WIDTH-1:0] c0_s5;
  reg [TT_WIDTH-1:0] tt_s5;
  reg sign_s5;

  always @(posedge clk) begin
    c2_pair_s5 <= c2_pair;
    c1_pair_s5 <= c1_pair;
    c0_s5      <= c0_s4;
    tt_s5      <= tt_s4;
    sign_s5    <= sign_s4;
  end

  // ==========================================================================
  // Stage 6: h = floor(C2 tt / 2^16) and C1 tt
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire [H_WIDTH-1:0] c2_tt = c2_pair_s5[0+:H_WIDTH] + c2_pair_s5[H_WIDTH+:H_WIDTH];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [Q_WIDTH-1:0] c1_tt = c1_pair_s5[0+:Q_WIDTH] + c1_pair_s5[Q_WIDTH+:Q_WIDTH];

  reg [H_KEEP-1:0] h_s6;
  reg [Q_WIDTH-1:0] c1_tt_s6;
  reg [C0_WIDTH-1:0] c0_s6;
  reg [TT_WIDTH-1:0] tt_s6;
  reg sign_s6;

  always @(posedge clk) begin
    h_s6     <= c2_tt[H_WIDTH-1:HCE_NOISE_H_SHIFT];
    c1_tt_s6 <= c1_tt;
    c0_s6    <= c0_s5;
    tt_s6    <= tt_s5;
    sign_s6  <= sign_s5;
  end

  // ==========================================================================
  // Stage 7: rows of h tt reduced to 2, and C0 2^14 + C1 tt from bit 14
  // ==========================================================================
  // The h tt pair is taken modulo 2^40, the width of C0 2^14 + r tt, so that
  // its halves can be summed apart.
  wire [2*BASE_WIDTH-1:0] h_pair;

  hce_noise_product #(
      .A_WIDTH(H_KEEP),
      .B_WIDTH(TT_WIDTH),
      .WIDTH  (BASE_WIDTH),
      .OUTPUTS(2)
  ) u_h_tt (
      .a   (h_s6),
      .b   (tt_s6),
      .sums(h_pair)
  );

  wire [Y_WIDTH-1:0] base_high = {{(Y_WIDTH - C0_WIDTH) {1'b0}}, c0_s6} +
      {{(Y_WIDTH - Q_WIDTH + FLOOR) {c1_tt_s6[Q_WIDTH-1]}}, c1_tt_s6[Q_WIDTH-1:FLOOR]};

  reg [2*BASE_WIDTH-1:0] h_pair_s7;
  reg [BASE_WIDTH-1:0] base_s7;
  reg sign_s7;

  always @(posedge clk) begin
    h_pair_s7 <= h_pair;
    base_s7   <= {base_high, c1_tt_s6[FLOOR-1:0]};
    sign_s7   <= sign_s6;
  end

  // ==========================================================================
  // Stage 8: carry-save sum of h tt and the base, carry out of the bits
  // below 2^14
  // ==========================================================================
  wire [2*BASE_WIDTH-1:0] total_pair;

  hce_csa #(
      .WIDTH     (BASE_WIDTH),
      .INPUTS    (3),
      .OUTPUTS   (2),
      .END_AROUND(0)
  ) u_total_csa (
      .terms({base_s7, h_pair_s7}),
      .sums (total_pair)
  );

  wire [BASE_WIDTH-1:0] total_first = total_pair[0+:BASE_WIDTH];
  wire [BASE_WIDTH-1:0] total_second = total_pair[BASE_WIDTH+:BASE_WIDTH];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FLOOR:0] below = {1'b0, total_first[FLOOR-1:0]} + {1'b0, total_second[FLOOR-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [Y_WIDTH-1:0] first_s8;
  reg [Y_WIDTH-1:0] second_s8;
  reg below_carry_s8;
  reg sign_s8;

  always @(posedge clk) begin
    first_s8       <= total_first[BASE_WIDTH-1:FLOOR];
    second_s8      <= total_second[BASE_WIDTH-1:FLOOR];
    below_carry_s8 <= below[FLOOR];
    sign_s8        <= sign_s7;
  end

  // ==========================================================================
  // Stage 9: y = C0 + floor(r tt / 2^14) and G = y / 2^4
  // ==========================================================================
  // The generator checks that y lies in 0 to 2^24 - 1, so the top bits of
  // the sum and the bits below the G point are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [Y_WIDTH-1:0] y = first_s8 + second_s8 + {{(Y_WIDTH - 1) {1'b0}}, below_carry_s8};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    magnitude <= y[HCE_NOISE_G_SHIFT+:G_WIDTH];
    sign      <= sign_s8;
  end

endmodule
