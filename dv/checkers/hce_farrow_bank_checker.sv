// ============================================================================
// hce_farrow_bank_checker.sv  Assertions on the Farrow bank contract
// ============================================================================

module hce_farrow_bank_checker #(
    parameter int INPUTS = 1
) (
    clk,
    rst_n,
    mem_block,
    mem_block_prev,
    tc_sel,
    tc_offset,
    tc_mu,
    fb_y
);

  `include "hce_params.vh"
  `include "hce_farrow_coef.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // verilog_format: off
  localparam int LANES      = HCE_TAPS * HCE_LANES;
  localparam int ELEMENT    = 2 * HCE_INTERP_WIDTH;
  localparam int OFFSET_MAX = HCE_BLOCK_SAMPLES - FARROW_TAPS;
  localparam int INPUT_FILL = HCE_LAT_ROW + HCE_LAT_MEM + 1;
  localparam int COUNT_MAX  = INPUT_FILL + HCE_LAT_FARROW;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input logic clk;
  input logic rst_n;
  input logic [INPUTS*HCE_TAPS*HCE_BLOCK_WIDTH-1:0] mem_block;
  input logic [INPUTS*HCE_TAPS*HCE_BLOCK_WIDTH-1:0] mem_block_prev;
  input logic [LANES-1:0] tc_sel;
  input logic [LANES*HCE_OFFSET_SEL_WIDTH-1:0] tc_offset;
  input logic [LANES*HCE_MU_WIDTH-1:0] tc_mu;
  input logic [INPUTS*LANES*ELEMENT-1:0] fb_y;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Table and widths the datapath is built on
  // ==========================================================================
  function automatic int coef(input int order, input int index);
    return $signed(FARROW_COEF[(order*FARROW_TAPS+index)*FARROW_COEF_WIDTH+:FARROW_COEF_WIDTH]);
  endfunction

  function automatic longint magnitude(input int order);
    longint sum = 0;
    for (int index = 0; index < FARROW_TAPS; index++) begin
      sum += (coef(order, index) < 0) ? -coef(order, index) : coef(order, index);
    end
    return sum;
  endfunction

  initial begin
    longint sum_bound;
    int mirror;
    int expected;

    assert (FARROW_TAPS % 2 == 0 && FARROW_TAPS + 3 <= HCE_BLOCK_SAMPLES)
    else $error("Farrow length %0d does not fit the window select", FARROW_TAPS);

    assert (HCE_LAT_FARROW == 4 + 2 * FARROW_ORDER)
    else $error("order %0d does not match the Farrow latency", FARROW_ORDER);

    assert (FARROW_SAMPLE_WIDTH == HCE_ADC_WIDTH && FARROW_FRAC_WIDTH == HCE_MU_WIDTH &&
            FARROW_OUT_WIDTH == HCE_INTERP_WIDTH)
    else $error("Farrow sample, fraction or output width differs from the block");

    assert (FARROW_FRAC_OFFSET == (1 << (FARROW_FRAC_WIDTH - 1)))
    else $error("fraction offset %0d is not half scale", FARROW_FRAC_OFFSET);

    assert (FARROW_SUB_SHIFT == FARROW_COEF_FRAC - FARROW_GUARD_FRAC)
    else $error("rounding shift %0d is not CFB - 4", FARROW_SUB_SHIFT);

    assert (FARROW_PREADD_WIDTH > FARROW_SAMPLE_WIDTH &&
            FARROW_B_WIDTH >= FARROW_SUM_WIDTH - FARROW_SUB_SHIFT &&
            FARROW_H_WIDTH >= FARROW_B_WIDTH && FARROW_H_WIDTH >= HCE_INTERP_WIDTH &&
            FARROW_PRODUCT_WIDTH - FARROW_FRAC_WIDTH < FARROW_H_WIDTH &&
            FARROW_PRODUCT_WIDTH <= FARROW_H_WIDTH + FARROW_FRAC_WIDTH)
    else $error("Farrow widths break the datapath width rules");

    // The rounding constant joins the sum before the shift, so it needs headroom
    sum_bound = 0;
    for (int order = 0; order <= FARROW_ORDER; order++) begin
      if (magnitude(order) > sum_bound) sum_bound = magnitude(order);
    end
    sum_bound = sum_bound * (longint'(1) << (FARROW_SAMPLE_WIDTH - 1));
    sum_bound = sum_bound + (longint'(1) << (FARROW_SUB_SHIFT - 1));
    assert (sum_bound < (longint'(1) << (FARROW_SUM_WIDTH - 1)))
    else $error("subfilter sum bound %0d overflows %0d bits", sum_bound, FARROW_SUM_WIDTH);

    for (int order = 0; order <= FARROW_ORDER; order++) begin
      for (int index = 0; index < FARROW_TAPS / 2; index++) begin
        mirror   = coef(order, FARROW_TAPS - 1 - index);
        expected = (order % 2 == 0) ? coef(order, index) : -coef(order, index);
        assert (mirror == expected)
        else $error("coefficient (%0d, %0d) breaks the table symmetry", order, index);
      end
    end
  end

  // ==========================================================================
  // Clocks since reset
  // ==========================================================================
  // Output clock 0 is registered upstream at E(11) and sampled here at E(12),
  // where the count is 12. Every input from then on must be known.
  int unsigned clocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clocks <= 0;
    else if (clocks < COUNT_MAX) clocks <= clocks + 1;
  end

  wire filled = (clocks >= INPUT_FILL);

  // The select leads the blocks by a clock
  logic [LANES-1:0] sel_late;

  always_ff @(posedge clk) sel_late <= tc_sel;

  // ==========================================================================
  // Per input and lane
  // ==========================================================================
  genvar input_index;
  genvar lane_index;
  generate
    for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin : g_input
      for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_lane
        localparam int TAP = lane_index / HCE_LANES;
        localparam int LANE = lane_index % HCE_LANES;
        localparam int BLOCK_INDEX = input_index * HCE_TAPS + TAP;
        localparam int Y_INDEX = input_index * LANES + lane_index;

        wire [HCE_OFFSET_SEL_WIDTH-1:0] offset;
        wire [HCE_MU_WIDTH-1:0] mu;
        wire [HCE_BLOCK_WIDTH-1:0] block;
        wire [HCE_BLOCK_WIDTH-1:0] block_prev;
        wire [ELEMENT-1:0] y;
        logic offset_known;
        logic controls_known;
        logic window_known;
        logic y_known;

        assign offset     = tc_offset[lane_index*HCE_OFFSET_SEL_WIDTH+:HCE_OFFSET_SEL_WIDTH];
        assign mu         = tc_mu[lane_index*HCE_MU_WIDTH+:HCE_MU_WIDTH];
        assign block      = mem_block[BLOCK_INDEX*HCE_BLOCK_WIDTH+:HCE_BLOCK_WIDTH];
        assign block_prev = mem_block_prev[BLOCK_INDEX*HCE_BLOCK_WIDTH+:HCE_BLOCK_WIDTH];
        assign y          = fb_y[Y_INDEX*ELEMENT+:ELEMENT];

        // Only the window samples of the selected block have to be known
        always_comb begin
          logic [HCE_BLOCK_WIDTH-1:0] chosen;
          offset_known   = !$isunknown(offset);
          controls_known = !$isunknown({sel_late[lane_index], offset, mu});
          window_known   = controls_known && (offset <= OFFSET_MAX);
          y_known        = !$isunknown(y);
          chosen         = sel_late[lane_index] ? block_prev : block;
          if (window_known) begin
            for (int position = 0; position < FARROW_TAPS; position++) begin
              if ($isunknown(chosen[(offset+position)*HCE_SAMPLE_WIDTH+:HCE_SAMPLE_WIDTH])) begin
                window_known = 1'b0;
              end
            end
          end
        end

        a_offset_range :
        assert property (filled && offset_known |-> offset <= OFFSET_MAX)
        else
          $error(
              "input %0d tap %0d lane %0d: window runs past the block end", input_index, TAP, LANE
          );

        a_controls_known :
        assert property (filled |-> controls_known)
        else
          $error(
              "input %0d tap %0d lane %0d: unknown select, offset or fraction",
              input_index,
              TAP,
              LANE
          );

        a_window_known :
        assert property (filled |-> window_known)
        else
          $error(
              "input %0d tap %0d lane %0d: unknown sample in the selected window",
              input_index,
              TAP,
              LANE
          );

        a_output_known :
        assert property (window_known |-> ##HCE_LAT_FARROW y_known)
        else
          $error(
              "input %0d tap %0d lane %0d: unknown output from known inputs", input_index, TAP, LANE
          );
      end
    end
  endgenerate

endmodule
