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
  localparam LEVELS = level_count(INPUTS);
  localparam SLOTS  = (INPUTS > OUTPUTS) ? INPUTS : OUTPUTS;
  // verilog_format: on

  input wire [INPUTS*WIDTH-1:0] terms;
  output wire [OUTPUTS*WIDTH-1:0] sums;

  // Constant functions, run during elaboration only, so they are left out
  // of coverage
  /* verilator coverage_off */
  // Vectors left after a number of 3:2 levels
  function integer count_after;
    input integer count;
    input integer levels;
    integer step;
    begin
      count_after = count;
      for (step = 0; step < levels; step = step + 1) begin
        if (count_after > OUTPUTS) count_after = 2 * (count_after / 3) + count_after % 3;
      end
    end
  endfunction

  function integer level_count;
    input integer count;
    integer left;
    begin
      left = count;
      level_count = 0;
      while (left > OUTPUTS) begin
        left = 2 * (left / 3) + left % 3;
        level_count = level_count + 1;
      end
    end
  endfunction
  /* verilator coverage_on */

  // ==========================================================================
  // Levels of full adders
  // ==========================================================================
  // Level l holds SLOTS vectors, those past its count tied to zero. A carry
  // out of the top bit is dropped modulo 2^W and wraps to bit 0 modulo
  // 2^W - 1, because 2^W = 1 there.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [(LEVELS+1)*SLOTS*WIDTH-1:0] level_bus;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar level;
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_input
      if (slot < INPUTS) begin : g_term
        assign level_bus[slot*WIDTH+:WIDTH] = terms[slot*WIDTH+:WIDTH];
      end else begin : g_zero
        assign level_bus[slot*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      end
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam COUNT = count_after(INPUTS, level);
      localparam GROUPS = COUNT / 3;
      localparam NEXT = count_after(INPUTS, level + 1);
      localparam BASE = level * SLOTS;
      localparam NEXT_BASE = (level + 1) * SLOTS;

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        if (slot < GROUPS) begin : g_adder
          wire [WIDTH-1:0] a = level_bus[(BASE+3*slot)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] b = level_bus[(BASE+3*slot+1)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] c = level_bus[(BASE+3*slot+2)*WIDTH+:WIDTH];
          // The top carry is dropped modulo 2^W
          /* verilator lint_off UNUSEDSIGNAL */
          wire [WIDTH-1:0] carry = (a & b) | (a & c) | (b & c);
          /* verilator lint_on UNUSEDSIGNAL */

          assign level_bus[(NEXT_BASE+2*slot)*WIDTH+:WIDTH] = a ^ b ^ c;
          if (END_AROUND != 0) begin : g_wrap
            assign level_bus[(NEXT_BASE+2*slot+1)*WIDTH+:WIDTH] = {
              carry[WIDTH-2:0], carry[WIDTH-1]
            };
          end else begin : g_drop
            assign level_bus[(NEXT_BASE+2*slot+1)*WIDTH+:WIDTH] = {carry[WIDTH-2:0], 1'b0};
          end
        end

        if (slot >= 2 * GROUPS && slot < NEXT) begin : g_pass
          assign level_bus[(NEXT_BASE+slot)*WIDTH+:WIDTH] =
              level_bus[(BASE+slot+GROUPS)*WIDTH+:WIDTH];
        end

        if (slot >= NEXT) begin : g_unused
          assign level_bus[(NEXT_BASE+slot)*WIDTH+:WIDTH] = {WIDTH{1'b0}};
        end
      end
    end
  endgenerate

  assign sums = level_bus[LEVELS*SLOTS*WIDTH+:OUTPUTS*WIDTH];

endmodule
