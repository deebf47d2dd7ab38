// ============================================================================
// hce_tap_ctrl_checker.sv  Assertions on the tap controller
// ============================================================================

module hce_tap_ctrl_checker #(
    parameter int OUTPUTS = 1,
    parameter int WINDOW  = 10
) (
    clk,
    rst_n,
    seq_pend_fields,
    seq_pend_mask,
    seq_pend_valid,
    seq_apply,
    seq_apply_lane,
    tc_row,
    tc_sel,
    tc_offset,
    tc_mu,
    tc_coef,
    tc_clamp_ev,
    tc_n_s5,
    tc_lead_s5
);

  `include "hce_params.vh"
  `include "hce_record.vh"

  input logic clk;
  input logic rst_n;
  input logic [HCE_TAPS*HCE_TF_WIDTH-1:0] seq_pend_fields;
  input logic [HCE_TAPS-1:0] seq_pend_mask;
  input logic seq_pend_valid;
  input logic seq_apply;
  input logic [HCE_LANE_BITS-1:0] seq_apply_lane;
  input logic [HCE_TAPS*HCE_ROW_ADDR_WIDTH-1:0] tc_row;
  input logic [HCE_TAPS*HCE_LANES-1:0] tc_sel;
  input logic [OUTPUTS*HCE_TAPS*HCE_LANES*HCE_OFFSET_SEL_WIDTH-1:0] tc_offset;
  input logic [OUTPUTS*HCE_TAPS*HCE_LANES*HCE_MU_WIDTH-1:0] tc_mu;
  input logic [OUTPUTS*HCE_TAPS*HCE_LANES*2*HCE_COEF_WIDTH-1:0] tc_coef;
  input logic [HCE_TAPS-1:0] tc_clamp_ev;
  input logic [OUTPUTS*HCE_TAPS*HCE_LANES*HCE_INT_WIDTH-1:0] tc_n_s5;
  input logic [HCE_TAPS*HCE_LANES-1:0] tc_lead_s5;

  localparam int ELEMENTS = OUTPUTS * HCE_TAPS * HCE_LANES;
  localparam int N_MAX = HCE_RING_SAMPLES + HCE_OFFSET_MAX / (1 << HCE_MU_WIDTH) - 1;
  localparam int APPLY_GAP = HCE_COMMIT_LEAD / HCE_LANES;
  localparam int PENDING_CLOCKS = 8;
  localparam int FILL_EDGES = HCE_LAT_ROW + HCE_LAT_MEM + HCE_LAT_FARROW;
  localparam int SEL_DELAY = HCE_LAT_ROW + HCE_LAT_MEM - HCE_LAT_APPLY - 1;
  localparam int ROW_DELAY = HCE_LAT_ROW - HCE_LAT_APPLY;

  // ==========================================================================
  // History and fill state
  // ==========================================================================
  int unsigned edges;
  int unsigned held;
  logic [HCE_TAPS*HCE_TF_WIDTH-1:0] fields_q;
  logic [HCE_TAPS-1:0] mask_q;
  logic filled;

  // Read by a testbench that must not pass with a failed assertion
  int unsigned failures = 0;

  wire same = seq_pend_valid && seq_pend_fields == fields_q && seq_pend_mask == mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges <= 0;
      held <= 0;
      fields_q <= '0;
      mask_q <= '0;
    end else begin
      if (edges < FILL_EDGES) edges <= edges + 1;
      held <= same ? held + 1 : (seq_pend_valid ? 1 : 0);
      fields_q <= seq_pend_fields;
      mask_q <= seq_pend_mask;
    end
  end

  assign filled = (edges >= FILL_EDGES);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Commit port
  // ==========================================================================
  a_apply_pending :
  assert property (seq_apply |-> seq_pend_valid)
  else begin
    failures++;
    $error("seq_apply without seq_pend_valid");
  end

  a_apply_stable :
  assert property (seq_apply |-> same && held >= PENDING_CLOCKS)
  else begin
    failures++;
    $error("pending record not stable for %0d clocks before seq_apply", PENDING_CLOCKS);
  end

  a_apply_gap :
  assert property (seq_apply |=> !seq_apply [* APPLY_GAP - 1])
  else begin
    failures++;
    $error("commits closer than %0d clocks", APPLY_GAP);
  end

  a_apply_known :
  assert property (!$isunknown(seq_apply) && (!seq_apply || !$isunknown(seq_apply_lane)))
  else begin
    failures++;
    $error("seq_apply or its lane unknown");
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  a_clamp_known :
  assert property (!$isunknown(tc_clamp_ev))
  else begin
    failures++;
    $error("tc_clamp_ev unknown");
  end

  a_outputs_known :
  assert property (filled |-> !$isunknown({tc_row, tc_sel, tc_offset, tc_mu, tc_coef}))
  else begin
    failures++;
    $error("tap controller output unknown");
  end

  genvar element;
  generate
    for (element = 0; element < ELEMENTS; element++) begin : g_element
      wire [HCE_INT_WIDTH-1:0] n = tc_n_s5[element*HCE_INT_WIDTH+:HCE_INT_WIDTH];

      a_n_range :
      assert property (filled |-> n <= N_MAX)
      else begin
        failures++;
        $error("integer delay %0d of element %0d past %0d", $sampled(n), element, N_MAX);
      end

      a_window_in_block :
      assert property (filled |->
                       tc_offset[element*HCE_OFFSET_SEL_WIDTH+:HCE_OFFSET_SEL_WIDTH] + WINDOW - 1
                       <= HCE_BLOCK_SAMPLES - 1)
      else begin
        failures++;
        $error("window of element %0d leaves its block", element);
      end
    end
  endgenerate

  genvar tap;
  generate
    for (tap = 0; tap < HCE_TAPS; tap++) begin : g_tap
      wire [HCE_LANES-1:0] sel = tc_sel[tap*HCE_LANES+:HCE_LANES];
      wire [HCE_ROW_ADDR_WIDTH-1:0] row = tc_row[tap*HCE_ROW_ADDR_WIDTH+:HCE_ROW_ADDR_WIDTH];
      wire committed = seq_apply && seq_pend_mask[tap];

      // Commits of this tap seen at the last SEL_DELAY edges
      logic [SEL_DELAY-1:0] commit_history;
      logic [HCE_ROW_ADDR_WIDTH-1:0] row_prev;
      wire [HCE_ROW_ADDR_WIDTH-1:0] row_step = row - row_prev;

      always_ff @(posedge clk) begin
        commit_history <= {commit_history[SEL_DELAY-2:0], committed};
        row_prev <= row;
      end

      // Lanes before the commit lane only, lane 3 never
      a_sel_shape :
      assert property (filled |-> !sel[3] && (!sel[2] || sel[1]) && (!sel[1] || sel[0]))
      else begin
        failures++;
        $error("tc_sel of tap %0d is %b", tap, $sampled(sel));
      end

      a_sel_after_commit :
      assert property (filled && sel != 0 |-> commit_history[SEL_DELAY-1])
      else begin
        failures++;
        $error("tc_sel of tap %0d without a commit", tap);
      end

      // Without a commit the block moves by at most one row a clock
      a_row_step :
      assert property (filled && !commit_history[ROW_DELAY-1] |-> row_step <= 1)
      else begin
        failures++;
        $error("tc_row of tap %0d jumps from %0d to %0d", tap, $sampled(row_prev), $sampled(row));
      end

      // The row follows the output that the lead flag names, which must be
      // the one with the larger integer delay
      if (OUTPUTS == 2) begin : g_lead
        for (genvar lane = 0; lane < HCE_LANES; lane++) begin : g_lane
          localparam int ELEMENT0 = tap * HCE_LANES + lane;
          localparam int ELEMENT1 = (HCE_TAPS + tap) * HCE_LANES + lane;
          wire lead = tc_lead_s5[tap*HCE_LANES+lane];
          wire [HCE_INT_WIDTH-1:0] n0 = tc_n_s5[ELEMENT0*HCE_INT_WIDTH+:HCE_INT_WIDTH];
          wire [HCE_INT_WIDTH-1:0] n1 = tc_n_s5[ELEMENT1*HCE_INT_WIDTH+:HCE_INT_WIDTH];

          a_lead_delay :
          assert property (filled |-> (lead ? n1 >= n0 : n0 >= n1))
          else begin
            failures++;
            $error("lead flag %0d of tap %0d lane %0d with delays %0d and %0d", $sampled(lead),
                   tap, lane, $sampled(n0), $sampled(n1));
          end
        end
      end
    end
  endgenerate

endmodule
