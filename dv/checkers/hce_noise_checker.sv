// ============================================================================
// hce_noise_checker.sv  Assertions on the noise source
// ============================================================================

module hce_noise_checker (
    clk,
    rst_n,
    regs_noise_level,
    regs_noise_reseed,
    noise_i,
    noise_q,
    lcg_load,
    mrg_load,
    seq_valid,
    mrg_value
);

  `include "hce_params.vh"
  `include "hce_noise_table.vh"

  // verilog_format: off
  localparam int LANES        = HCE_NOISE_LANES;
  localparam int NOISE_LAG    = 37;   // output clock m registered at E(m + 36), sampled one later
  localparam int RESET_START  = 492;
  localparam int LOAD_DELAY   = 514;  // reseed sampled at E(p), block 0 loaded at E(p + 514)
  localparam int LEVEL_DELAY  = 7;    // level sampled at E(x - 7) for the noise sampled at E(x)
  localparam int COUNT_WIDTH  = 11;
  localparam logic [30:0] MODULUS = '1;
  localparam logic [HCE_NOISE_WIDTH-1:0] MOST_NEGATIVE = {1'b1, {(HCE_NOISE_WIDTH - 1) {1'b0}}};
  // verilog_format: on

  input logic clk;
  input logic rst_n;
  input logic [19:0] regs_noise_level;
  input logic regs_noise_reseed;
  input logic [HCE_LANES*HCE_NOISE_WIDTH-1:0] noise_i;
  input logic [HCE_LANES*HCE_NOISE_WIDTH-1:0] noise_q;
  input logic lcg_load;
  input logic mrg_load;
  input logic seq_valid;
  input logic [LANES*31-1:0] mrg_value;

  // ---------------------------------------------------------------------------
  // Own clock count since reset
  // ---------------------------------------------------------------------------
  // The count is x when sampled at E(x), and stops past the first start.
  logic [COUNT_WIDTH-1:0] since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset <= RESET_START + NOISE_LAG) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  // Clocks since the last restart, 0 when sampled at E(0) and at the edge
  // that samples a reseed pulse, and stopping past the load delay
  logic [COUNT_WIDTH-1:0] since_restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_restart <= '0;
    end else if (regs_noise_reseed) begin
      since_restart <= 1;
    end else if (since_restart <= LOAD_DELAY) begin
      since_restart <= since_restart + 1'b1;
    end
  end

  function automatic logic has_most_negative(input logic [HCE_LANES*HCE_NOISE_WIDTH-1:0] word);
    for (int k = 0; k < HCE_LANES; k++) begin
      if (word[k*HCE_NOISE_WIDTH+:HCE_NOISE_WIDTH] == MOST_NEGATIVE) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic all_canonical(input logic [LANES*31-1:0] values);
    for (int lane = 0; lane < LANES; lane++) begin
      if (values[lane*31+:31] == MODULUS) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Zero noise in reset, before the first start and at level zero
  // ---------------------------------------------------------------------------
  // The first edge is not judged. With a random start state a reset net that
  // starts low never falls, so the flops keep their start values until then.
  logic judged = 1'b0;

  always @(posedge clk) begin
    judged <= 1'b1;
  end

  a_zero_in_reset :
  assert property (@(posedge clk) judged && !rst_n |-> (noise_i == '0) && (noise_q == '0));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({noise_i, noise_q}));

  a_zero_before_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      (since_reset < RESET_START + NOISE_LAG) |-> (noise_i == '0) && (noise_q == '0));

  a_zero_at_level_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset >= LEVEL_DELAY) && ($past(
      regs_noise_level, LEVEL_DELAY
  ) == '0) |-> (noise_i == '0) && (noise_q == '0));

  a_symmetric_range :
  assert property (@(posedge clk) disable iff (!rst_n) !has_most_negative(
      noise_i
  ) && !has_most_negative(
      noise_q
  ));

  // ---------------------------------------------------------------------------
  // Restart and ring load
  // ---------------------------------------------------------------------------
  a_load_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      mrg_load
  ) |-> lcg_load [* 4] ##1 (!lcg_load && mrg_load) [* 4] ##1 !mrg_load);

  a_lcg_load_with_mrg :
  assert property (@(posedge clk) disable iff (!rst_n) lcg_load |-> mrg_load);

  // A load follows the last restart by exactly the load delay, and a later
  // reseed inside that delay cancels it
  a_load_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (since_reset > 0) |-> ((since_restart == LOAD_DELAY) == $rose(
      mrg_load
  )));

  a_valid_from_first_load :
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset > 0) |-> (seq_valid == ($past(
      seq_valid
  ) || $past(
      mrg_load
  ))));

  a_mrg_canonical :
  assert property (@(posedge clk) disable iff (!rst_n) seq_valid |-> all_canonical(mrg_value));

  c_reseed_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n)
      regs_noise_reseed ##1 !regs_noise_reseed [* 1: LOAD_DELAY - 2] ##1 regs_noise_reseed);

  c_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      noise_i[HCE_NOISE_WIDTH-2:0] == {(HCE_NOISE_WIDTH - 1) {1'b1}});

endmodule
