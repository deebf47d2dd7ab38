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
  localparam H_WIDTH     = C2_WIDTH + TT_WIDTH + 1;
  localparam H_KEEP      = H_WIDTH - HCE_NOISE_H_SHIFT;
  localparam Q_WIDTH     = C1_WIDTH + TT_WIDTH + 1;
  localparam Q_KEEP      = Q_WIDTH - HCE_NOISE_Y_SHIFT;
  localparam Y_WIDTH     = C0_WIDTH + 1;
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
  reg [63:0] z_s1;

  always @(posedge clk) begin
    z_s1 <= {lcg[63:32] + {1'b0, mrg}, lcg[31:0]};
  end

  // ==========================================================================
  // Stage 2: leading zeros of U
  // ==========================================================================
  reg [U_WIDTH-1:0] u_s2;
  reg [LZ_WIDTH-1:0] zeros_s2;
  reg sign_s2;

  always @(posedge clk) begin
    u_s2     <= z_s1[U_WIDTH-1:0];
    zeros_s2 <= leading_zeros(z_s1[U_WIDTH-1:0]);
    sign_s2  <= z_s1[63];
  end

  // ==========================================================================
  // Stage 3: bits below the leading one
  // ==========================================================================
  // Only the segment and position bits are kept, the rest of U is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [U_WIDTH-1:0] aligned = u_s2 << zeros_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [LZ_WIDTH-1:0] zeros_s3;
  reg [SEG_BITS-1:0] segment_s3;
  reg [POS_BITS-1:0] position_s3;
  reg sign_s3;

  always @(posedge clk) begin
    zeros_s3    <= zeros_s2;
    segment_s3  <= aligned[U_WIDTH-2-:SEG_BITS];
    position_s3 <= aligned[U_WIDTH-2-SEG_BITS-:POS_BITS];
    sign_s3     <= sign_s2;
  end

  // ==========================================================================
  // Stage 4: table entry
  // ==========================================================================
  wire [LZ_WIDTH+SEG_BITS-1:0] address = {zeros_s3, segment_s3};
  wire [ENTRY_WIDTH-1:0] entry = HCE_NOISE_TABLE[address*ENTRY_WIDTH+:ENTRY_WIDTH];

  reg [C0_WIDTH-1:0] c0_s4;
  reg signed [C1_WIDTH-1:0] c1_s4;
  reg signed [C2_WIDTH-1:0] c2_s4;
  reg [TT_WIDTH-1:0] tt_s4;
  reg sign_s4;

  always @(posedge clk) begin
    c0_s4   <= entry[C0_WIDTH-1:0];
    c1_s4   <= entry[C0_WIDTH+:C1_WIDTH];
    c2_s4   <= entry[C0_WIDTH+C1_WIDTH+:C2_WIDTH];
    tt_s4   <= {position_s3, 1'b1};
    sign_s4 <= sign_s3;
  end

  // ==========================================================================
  // Stage 5: C2 tt
  // ==========================================================================
  // Only the bits above the floor point are used
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [H_WIDTH-1:0] h_prod_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [C0_WIDTH-1:0] c0_s5;
  reg signed [C1_WIDTH-1:0] c1_s5;
  reg [TT_WIDTH-1:0] tt_s5;
  reg sign_s5;

  always @(posedge clk) begin
    h_prod_s5 <= c2_s4 * $signed({1'b0, tt_s4});
    c0_s5     <= c0_s4;
    c1_s5     <= c1_s4;
    tt_s5     <= tt_s4;
    sign_s5   <= sign_s4;
  end

  // ==========================================================================
  // Stage 6: r = C1 + h
  // ==========================================================================
  // The table generator checks that r fits C1_WIDTH bits for every entry.
  wire signed [H_KEEP-1:0] h = h_prod_s5[H_WIDTH-1:HCE_NOISE_H_SHIFT];

  reg signed [C1_WIDTH-1:0] r_s6;
  reg [C0_WIDTH-1:0] c0_s6;
  reg [TT_WIDTH-1:0] tt_s6;
  reg sign_s6;

  always @(posedge clk) begin
    r_s6    <= c1_s5 + {{(C1_WIDTH - H_KEEP) {h[H_KEEP-1]}}, h};
    c0_s6   <= c0_s5;
    tt_s6   <= tt_s5;
    sign_s6 <= sign_s5;
  end

  // ==========================================================================
  // Stage 7: r tt
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [Q_WIDTH-1:0] q_prod_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [C0_WIDTH-1:0] c0_s7;
  reg sign_s7;

  always @(posedge clk) begin
    q_prod_s7 <= r_s6 * $signed({1'b0, tt_s6});
    c0_s7     <= c0_s6;
    sign_s7   <= sign_s6;
  end

  // ==========================================================================
  // Stage 8: y = C0 + r tt / 2^14 and G = y / 2^4
  // ==========================================================================
  // The generator checks that y lies in 0 to 2^24 - 1, so the top bit of the
  // sum and the bits below the G point are dropped.
  wire signed [Q_KEEP-1:0] q = q_prod_s7[Q_WIDTH-1:HCE_NOISE_Y_SHIFT];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [Y_WIDTH-1:0] y = {1'b0, c0_s7} + {{(Y_WIDTH - Q_KEEP) {q[Q_KEEP-1]}}, q};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    magnitude <= y[HCE_NOISE_G_SHIFT+:G_WIDTH];
    sign      <= sign_s7;
  end

endmodule
