// ============================================================================
// hce_cir_stamp_checker.sv  Assertions on the divider and timestamp
// ============================================================================

module hce_cir_stamp_checker (
    clk,
    rst_n,
    stamp_start,
    flush,
    det_not_found,
    det_edge_at_start,
    det_edge_index,
    det_edge_power,
    det_before_power,
    det_thresh,
    dividing,
    stamp_frac,
    stamp_ts
);

  `include "hce_cir_params.vh"

  localparam int StepWidth = 6;
  localparam int InputWidth = 2 + HCE_CIR_TAU_WIDTH + 2 * HCE_CIR_POWER_WIDTH +
      HCE_CIR_THRESH_WIDTH;

  input logic clk;
  input logic rst_n;
  input logic stamp_start;
  input logic flush;
  input logic det_not_found;
  input logic det_edge_at_start;
  input logic [HCE_CIR_TAU_WIDTH-1:0] det_edge_index;
  input logic [HCE_CIR_POWER_WIDTH-1:0] det_edge_power;
  input logic [HCE_CIR_POWER_WIDTH-1:0] det_before_power;
  input logic [HCE_CIR_THRESH_WIDTH-1:0] det_thresh;
  input logic dividing;
  input logic [HCE_CIR_FRAC_WIDTH-1:0] stamp_frac;
  input logic [HCE_CIR_TS_WIDTH-1:0] stamp_ts;

  wire [InputWidth-1:0] inputs = {
    det_not_found, det_edge_at_start, det_edge_index, det_edge_power, det_before_power, det_thresh
  };

  // ---------------------------------------------------------------------------
  // Own count of the clocks from stamp_start
  // ---------------------------------------------------------------------------
  logic active_q;
  logic [StepWidth-1:0] count_q;
  logic [StepWidth-1:0] steps_q;

  wire in_run = stamp_start || active_q;
  wire [StepWidth-1:0] offset = stamp_start ? '0 : count_q;
  wire at_c4 = in_run && (offset == StepWidth'(HCE_CIR_STAMP_FIXED));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      count_q  <= '0;
      steps_q  <= '0;
    end else if (flush) begin
      active_q <= 1'b0;
    end else if (in_run) begin
      active_q <= !at_c4;
      count_q  <= offset + 1'b1;
      steps_q  <= (stamp_start ? '0 : steps_q) + StepWidth'(dividing);
    end
  end

  // ---------------------------------------------------------------------------
  // Divider
  // ---------------------------------------------------------------------------
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_start |-> !active_q);

  // The operands take four clocks, then one step a clock
  a_sixteen_steps :
  assert property (@(posedge clk) disable iff (!rst_n || flush) stamp_start |=>
      !dividing [* 3] ##1 dividing [* HCE_CIR_FRAC_WIDTH] ##1 !dividing);

  a_steps_counted :
  assert property (@(posedge clk) disable iff (!rst_n) at_c4 |->
      steps_q == StepWidth'(HCE_CIR_FRAC_WIDTH));

  a_divide_inside_run :
  assert property (@(posedge clk) disable iff (!rst_n) dividing |-> active_q);

  // The detector holds its results from c3 until the next det_start
  a_inputs_stable :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> $stable(inputs));

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The first edge is not judged, as a reset net that starts low in a random
  // start state never falls
  logic judged = 1'b0;

  always @(posedge clk) begin
    judged <= 1'b1;
  end

  a_outputs_zero_in_reset :
  assert property (@(posedge clk) judged && !rst_n |-> (stamp_frac == '0) && (stamp_ts == '0));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({stamp_frac, stamp_ts}));

  a_outputs_only_at_c4 :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {stamp_frac, stamp_ts}
  ) |-> at_c4 && $past(
      !flush
  ));

  a_not_found_zero :
  assert property (@(posedge clk) disable iff (!rst_n) at_c4 && det_not_found |->
      (stamp_frac == '0) && (stamp_ts == '0));

  a_at_start_no_fraction :
  assert property (@(posedge clk) disable iff (!rst_n) at_c4 && det_edge_at_start |->
      (stamp_frac == '0) && (stamp_ts[HCE_CIR_FRAC_WIDTH-1:0] == '0));

  // TS - t0 2^16 is not checked here, but its fraction is always -g
  a_fraction_of_ts :
  assert property (@(posedge clk) disable iff (!rst_n) at_c4 && !det_not_found |->
      stamp_ts[HCE_CIR_FRAC_WIDTH-1:0] == HCE_CIR_FRAC_WIDTH'(-stamp_frac));

endmodule
