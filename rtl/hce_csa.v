// ============================================================================
// hce_csa.v  Carry-save reduction modulo 2^W or 2^W - 1
// ============================================================================

module hce_csa #(
    parameter WIDTH      = 31,
    parameter INPUTS     = 3,
    parameter OUTPUTS    = 2,
    parameter END_AROUND = 1
) (
    terms,
    sums
);

  // verilog_format: off
  localparam GROUPS = INPUTS / 3;
  localparam NEXT   = 2 * GROUPS + INPUTS % 3;
  // verilog_format: on

  input wire [INPUTS*WIDTH-1:0] terms;
  output wire [OUTPUTS*WIDTH-1:0] sums;

  // ==========================================================================
  // One level of full adders, then the rest of the tree
  // ==========================================================================
  // Each level is an instance of its own, so every level drives a vector of
  // its own and the simulator's dataflow pass sees no false cycle. A carry
  // out of the top bit is dropped modulo 2^W and wraps to bit 0 modulo
  // 2^W - 1, because 2^W = 1 there.
  genvar group;
  generate
    if (INPUTS <= OUTPUTS) begin : g_done
      if (INPUTS < OUTPUTS) begin : g_pad
        assign sums = {{(OUTPUTS - INPUTS) * WIDTH{1'b0}}, terms};
      end else begin : g_same
        assign sums = terms;
      end
    end else begin : g_level
      wire [NEXT*WIDTH-1:0] reduced;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_adder
        wire [WIDTH-1:0] a = terms[(3*group)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] b = terms[(3*group+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] c = terms[(3*group+2)*WIDTH+:WIDTH];
        // The top carry is dropped modulo 2^W
        /* verilator lint_off UNUSEDSIGNAL */
        wire [WIDTH-1:0] carry = (a & b) | (a & c) | (b & c);
        /* verilator lint_on UNUSEDSIGNAL */

        assign reduced[(2*group)*WIDTH+:WIDTH] = a ^ b ^ c;
        if (END_AROUND != 0) begin : g_wrap
          assign reduced[(2*group+1)*WIDTH+:WIDTH] = {carry[WIDTH-2:0], carry[WIDTH-1]};
        end else begin : g_drop
          assign reduced[(2*group+1)*WIDTH+:WIDTH] = {carry[WIDTH-2:0], 1'b0};
        end
      end

      // Terms left over from the groups of three
      if (NEXT > 2 * GROUPS) begin : g_pass
        assign reduced[NEXT*WIDTH-1:2*GROUPS*WIDTH] = terms[INPUTS*WIDTH-1:3*GROUPS*WIDTH];
      end

      hce_csa #(
          .WIDTH     (WIDTH),
          .INPUTS    (NEXT),
          .OUTPUTS   (OUTPUTS),
          .END_AROUND(END_AROUND)
      ) u_next (
          .terms(reduced),
          .sums (sums)
      );
    end
  endgenerate

endmodule
