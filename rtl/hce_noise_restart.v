// ============================================================================
// hce_noise_restart.v  Seeding engines, preload buffers and ring load
// ============================================================================

module hce_noise_restart #(
    parameter [63:0] LCG_ADD = 64'd1
) (
    clk,
    rst_n,
    reseed,
    seed,
    lcg_load,
    lcg_load_word,
    mrg_load,
    mrg_load_word,
    seq_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_noise_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam LANES        = HCE_NOISE_LANES;
  localparam MRG_WIDTH    = 31;
  localparam LCG_VALUES   = LANES * HCE_NOISE_LCG_DEPTH;   // 32
  localparam MRG_VALUES   = LANES * HCE_NOISE_MRG_DEPTH;   // 64
  localparam LCG_PERIOD   = HCE_NOISE_LCG_DEPTH;           // clocks per engine step
  localparam MRG_PERIOD   = HCE_NOISE_MRG_DEPTH;
  localparam COUNT_WIDTH  = 10;
  localparam BLOCK_WIDTH  = $clog2(HCE_NOISE_MRG_DEPTH);
  localparam LCG_INDEX    = 5;
  localparam MRG_INDEX    = 6;
  // The last MRG value is written after the engine count reaches this value,
  // and the ring takes block 0 two edges later.
  localparam [COUNT_WIDTH-1:0] LAST_COUNT = MRG_VALUES * MRG_PERIOD;
  localparam [COUNT_WIDTH-1:0] LCG_LAST   = LCG_VALUES * LCG_PERIOD;
  localparam [BLOCK_WIDTH-1:0] LCG_BLOCKS_END = HCE_NOISE_LCG_DEPTH - 1;
  localparam [BLOCK_WIDTH-1:0] MRG_BLOCKS_END = {BLOCK_WIDTH{1'b1}};
  localparam [MRG_WIDTH-1:0]   MODULUS    = {MRG_WIDTH{1'b1}};
  localparam [5*MRG_WIDTH-1:0] ENGINE_COEF = {
    HCE_NOISE_MRG_A5, {(3 * MRG_WIDTH) {1'b0}}, HCE_NOISE_MRG_A1
  };
  // verilog_format: on

  input wire clk;
  input wire rst_n;
  input wire reseed;
  input wire [127:0] seed;
  output reg lcg_load;
  output wire [LANES*64-1:0] lcg_load_word;
  output reg mrg_load;
  output wire [LANES*MRG_WIDTH-1:0] mrg_load_word;
  output reg seq_valid;

  function [MRG_WIDTH-1:0] residue;
    input [MRG_WIDTH-1:0] field;
    begin
      residue = (field == MODULUS) ? {MRG_WIDTH{1'b0}} : field;
    end
  endfunction

  // ==========================================================================
  // Restart control
  // ==========================================================================
  // The first edge out of reset restarts from the seed inputs, which hold the
  // register reset values at that time.
  reg start_q;
  reg busy_q;
  reg [COUNT_WIDTH-1:0] count_q;

  wire restart = reseed | start_q;
  wire engine_done = busy_q && (count_q == LAST_COUNT) && !restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b1;
      busy_q  <= 1'b0;
      count_q <= {COUNT_WIDTH{1'b0}};
    end else begin
      start_q <= 1'b0;
      if (restart) begin
        busy_q  <= 1'b1;
        count_q <= {COUNT_WIDTH{1'b0}};
      end else if (busy_q) begin
        busy_q  <= !engine_done;
        count_q <= count_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // LCG engine, one value every LCG_PERIOD clocks
  // ==========================================================================
  // The step pipeline carries one live value. The other slots hold stale
  // values that are never written to the buffer.
  wire [63:0] lcg_value;
  reg  [63:0] lcg_buffer[0:LCG_VALUES-1];

  hce_noise_lcg_step #(
      .MULT(HCE_NOISE_LCG_MULT),
      .ADD (LCG_ADD)
  ) u_lcg_engine (
      .clk       (clk),
      .load      (restart),
      .load_value(seed[63:0]),
      .state     (lcg_value)
  );

  wire lcg_write = busy_q && (count_q[1:0] == 2'd0) && (count_q != 0) && (count_q <= LCG_LAST);
  wire [LCG_INDEX-1:0] lcg_index = count_q[LCG_INDEX+1:2] - 1'b1;

  always @(posedge clk) begin
    if (lcg_write) lcg_buffer[lcg_index] <= lcg_value;
  end

  // ==========================================================================
  // MRG engine, one value every MRG_PERIOD clocks
  // ==========================================================================
  // history holds Y(n - 2) to Y(n - 5) while the engine output is Y(n - 1).
  wire [MRG_WIDTH-1:0] mrg_value;
  reg [4*MRG_WIDTH-1:0] history_q;
  reg [MRG_WIDTH-1:0] mrg_buffer[0:MRG_VALUES-1];

  wire [MRG_WIDTH-1:0] seed_y1 = residue(seed[94:64]);
  wire [MRG_WIDTH-1:0] seed_y2 = residue(seed[126:96]);
  wire [MRG_WIDTH-1:0] seed_y3 = {{(MRG_WIDTH - 2) {1'b0}}, seed[127], seed[95]};
  wire [MRG_WIDTH-1:0] seed_y4 = {MRG_WIDTH{1'b0}};
  wire [MRG_WIDTH-1:0] seed_y5 = {{(MRG_WIDTH - 1) {1'b0}}, 1'b1};

  hce_noise_mrg_step #(
      .COEF(ENGINE_COEF)
  ) u_mrg_engine (
      .clk       (clk),
      .load      (restart),
      .load_value(seed_y1),
      .history   ({history_q, mrg_value}),
      .value     (mrg_value)
  );

  wire mrg_step = busy_q && (count_q[2:0] == 3'd0);
  wire mrg_write = mrg_step && (count_q != 0);
  wire [MRG_INDEX-1:0] mrg_index = count_q[MRG_INDEX+2:3] - 1'b1;

  always @(posedge clk) begin
    if (restart) history_q <= {seed_y5, seed_y4, seed_y3, seed_y2};
    else if (mrg_step) history_q <= {history_q[3*MRG_WIDTH-1:0], mrg_value};
  end

  always @(posedge clk) begin
    if (mrg_write) mrg_buffer[mrg_index] <= mrg_value;
  end

  // ==========================================================================
  // Ring load, one block a clock
  // ==========================================================================
  // The load runs to its end even when a reseed arrives meanwhile, because
  // the new engine run writes every buffer entry later than it is read.
  reg [BLOCK_WIDTH-1:0] block_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lcg_load  <= 1'b0;
      mrg_load  <= 1'b0;
      block_q   <= {BLOCK_WIDTH{1'b0}};
      seq_valid <= 1'b0;
    end else begin
      if (engine_done) begin
        lcg_load <= 1'b1;
        mrg_load <= 1'b1;
        block_q  <= {BLOCK_WIDTH{1'b0}};
      end else if (mrg_load) begin
        lcg_load <= lcg_load && (block_q != LCG_BLOCKS_END);
        mrg_load <= (block_q != MRG_BLOCKS_END);
        block_q  <= block_q + 1'b1;
      end
      if (mrg_load) seq_valid <= 1'b1;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [2:0] LANE = lane;
      assign lcg_load_word[lane*64+:64] = lcg_buffer[{block_q[1:0], LANE}];
      assign mrg_load_word[lane*MRG_WIDTH+:MRG_WIDTH] = mrg_buffer[{block_q, LANE}];
    end
  endgenerate

endmodule
