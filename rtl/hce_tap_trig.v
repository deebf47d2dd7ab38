// ============================================================================
// hce_tap_trig.v  Quarter-wave table lookup of a folded angle
// ============================================================================

module hce_tap_trig (
    index,
    lower,
    upper
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_trig_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam VW = HCE_TRIG_VALUE_WIDTH;
  localparam QUARTER = HCE_TRIG_ENTRIES - 1;
  localparam HALF = QUARTER / 2;
  localparam INDEX_WIDTH = 10;
  localparam TABLE_BITS = INDEX_WIDTH - 1;
  localparam [VW-1:0] MIDDLE = HCE_TRIG_TABLE[HALF*VW+:VW];

  input wire [INDEX_WIDTH-1:0] index;
  output wire [VW-1:0] lower;
  output wire [VW-1:0] upper;

  // The index runs from 0 to HALF. Each table covers 0 to HALF - 1 and gives
  // TRIG(index) and TRIG(QUARTER - index), and HALF itself is decoded apart.
  wire [HALF*VW-1:0] lower_table = HCE_TRIG_TABLE[HALF*VW-1:0];
  wire [HALF*VW-1:0] upper_table;

  genvar entry;
  generate
    for (entry = 0; entry < HALF; entry = entry + 1) begin : g_entry
      assign upper_table[entry*VW+:VW] = HCE_TRIG_TABLE[(QUARTER-entry)*VW+:VW];
    end
  endgenerate

  wire middle = index[TABLE_BITS];
  wire [TABLE_BITS-1:0] address = index[TABLE_BITS-1:0];

  assign lower = middle ? MIDDLE : lower_table[address*VW+:VW];
  assign upper = middle ? MIDDLE : upper_table[address*VW+:VW];

endmodule
