// ============================================================================
// hce_combiner_checker.sv  Assertions on the combiner outputs
// ============================================================================

module hce_combiner_checker (
    clk,
    rst_n,
    regs_sat_clear,
    dac_i,
    dac_q,
    comb_sat_ev,
    comb_sat_i,
    comb_sat_q,
    sat_count_i,
    sat_count_q,
    clip_i_s11,
    clip_q_s11
);

  `include "hce_params.vh"

  localparam int WakeWidth = $clog2(HCE_LATENCY + 2);
  localparam logic [HCE_SAT_COUNT_WIDTH-1:0] CountMax = '1;

  input logic clk;
  input logic rst_n;
  input logic regs_sat_clear;
  input logic [HCE_DAC_BUS_WIDTH-1:0] dac_i;
  input logic [HCE_DAC_BUS_WIDTH-1:0] dac_q;
  input logic comb_sat_ev;
  input logic [HCE_SAT_COUNT_WIDTH-1:0] comb_sat_i;
  input logic [HCE_SAT_COUNT_WIDTH-1:0] comb_sat_q;
  input logic [HCE_SAT_COUNT_WIDTH-1:0] sat_count_i;
  input logic [HCE_SAT_COUNT_WIDTH-1:0] sat_count_q;
  input logic [HCE_LANES-1:0] clip_i_s11;
  input logic [HCE_LANES-1:0] clip_q_s11;

  // ---------------------------------------------------------------------------
  // Own clock count since reset
  // ---------------------------------------------------------------------------
  // The count is x when sampled at E(x), and stops above HCE_LATENCY.
  logic [WakeWidth-1:0] since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset <= HCE_LATENCY) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  function automatic logic [HCE_SAT_COUNT_WIDTH-1:0] count_after(
      input logic [HCE_SAT_COUNT_WIDTH-1:0] count, input logic [HCE_LANES-1:0] flags);
    logic [HCE_SAT_COUNT_WIDTH:0] sum;
    sum = {1'b0, count} + $countones(flags);
    return sum[HCE_SAT_COUNT_WIDTH] ? CountMax : sum[HCE_SAT_COUNT_WIDTH-1:0];
  endfunction

  function automatic logic at_rail(input logic [HCE_DAC_BUS_WIDTH-1:0] word,
                                   input logic [HCE_LANES-1:0] flags);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < HCE_LANES; k++) begin
      // Both rails in both formats have the 15 low bits all equal
      if (flags[k] && !(&word[k*HCE_DAC_WIDTH+:HCE_DAC_WIDTH-1] ||
                        !(|word[k*HCE_DAC_WIDTH+:HCE_DAC_WIDTH-1]))) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // Zero output until E(L)
  // ---------------------------------------------------------------------------
  // The first edge is not judged. With a random start state a reset net that
  // starts low never falls, so the flops keep their start values until then.
  logic judged = 1'b0;

  always @(posedge clk) begin
    judged <= 1'b1;
  end

  a_dac_zero_in_reset :
  assert property (@(posedge clk) judged && !rst_n |-> (dac_i == '0) && (dac_q == '0) && !comb_sat_ev);

  a_dac_zero_until_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (since_reset <= HCE_LATENCY) |-> (dac_i == '0) && (dac_q == '0) && !comb_sat_ev);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dac_i, dac_q, comb_sat_ev, comb_sat_i, comb_sat_q}
  ));

  // ---------------------------------------------------------------------------
  // Saturation event and flags
  // ---------------------------------------------------------------------------
  a_sat_ev_matches_flags :
  assert property (@(posedge clk) disable iff (!rst_n) comb_sat_ev == |{clip_i_s11, clip_q_s11});

  a_sat_i_at_rail :
  assert property (@(posedge clk) disable iff (!rst_n) at_rail(dac_i, clip_i_s11));

  a_sat_q_at_rail :
  assert property (@(posedge clk) disable iff (!rst_n) at_rail(dac_q, clip_q_s11));

  // ---------------------------------------------------------------------------
  // Counters and their output registers
  // ---------------------------------------------------------------------------
  a_sat_i_registered :
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset > 0) |-> comb_sat_i == $past(
      sat_count_i
  ));

  a_sat_q_registered :
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset > 0) |-> comb_sat_q == $past(
      sat_count_q
  ));

  a_sat_i_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset > 0) && $past(
      regs_sat_clear
  ) |-> sat_count_i == '0);

  a_sat_q_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset > 0) && $past(
      regs_sat_clear
  ) |-> sat_count_q == '0);

  a_sat_i_step :
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset > 0) && !$past(
      regs_sat_clear
  ) |-> sat_count_i == count_after(
      $past(sat_count_i), $past(clip_i_s11)
  ));

  a_sat_q_step :
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset > 0) && !$past(
      regs_sat_clear
  ) |-> sat_count_q == count_after(
      $past(sat_count_q), $past(clip_q_s11)
  ));

  a_sat_i_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset > 0) && !$past(
      regs_sat_clear
  ) |-> sat_count_i >= $past(
      sat_count_i
  ));

  a_sat_q_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset > 0) && !$past(
      regs_sat_clear
  ) |-> sat_count_q >= $past(
      sat_count_q
  ));

  c_sat_i_pinned :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      sat_count_i
  ) == CountMax && $past(
      clip_i_s11
  ) != '0 && !$past(
      regs_sat_clear
  ));

endmodule
