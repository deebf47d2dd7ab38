// ============================================================================
// hce_delay_mem.v  Delay memory of one input stream
// ============================================================================

module hce_delay_mem (
    clk,
    rst_n,
    adc_i,
    adc_q,
    tc_row,
    mem_block,
    mem_block_prev
);

  `include "hce_params.vh"

  localparam ROW_WIDTH = HCE_ROW_SAMPLES * HCE_SAMPLE_WIDTH;
  localparam BANK_ADDR_WIDTH = 7;
  localparam VALID_MIN_WIDTH = 12;
  localparam STAGES = 5;

  input wire clk;
  input wire rst_n;
  input wire [HCE_ADC_BUS_WIDTH-1:0] adc_i;
  input wire [HCE_ADC_BUS_WIDTH-1:0] adc_q;
  input wire [HCE_TAPS*HCE_ROW_ADDR_WIDTH-1:0] tc_row;
  output wire [HCE_TAPS*HCE_BLOCK_WIDTH-1:0] mem_block;
  output wire [HCE_TAPS*HCE_BLOCK_WIDTH-1:0] mem_block_prev;

  // --------------------------------------------------------------------------
  // Budget check
  // --------------------------------------------------------------------------
  // The replica has a fixed number of stages, so a change of the budget must
  // fail elaboration rather than shift the block against the Farrow bank.
  generate
    if (HCE_LAT_MEM != STAGES) begin : gen_budget_mismatch
      hce_delay_mem_latency_mismatch u_latency_mismatch ();
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Head buffer shared by the replicas
  // --------------------------------------------------------------------------
  wire [HCE_BANKS*ROW_WIDTH-1:0] head_rows;
  wire [          HCE_BANKS-1:0] head_wr_bank_en;
  wire [    BANK_ADDR_WIDTH-1:0] head_wr_addr;
  wire [          ROW_WIDTH-1:0] head_wr_data;
  wire [ HCE_ROW_ADDR_WIDTH-1:0] head_ref_row;
  wire                           head_ref_even;
  wire [    VALID_MIN_WIDTH-1:0] head_valid_min;

  hce_delay_head u_head (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_i          (adc_i),
      .adc_q          (adc_q),
      .head_rows      (head_rows),
      .head_wr_bank_en(head_wr_bank_en),
      .head_wr_addr   (head_wr_addr),
      .head_wr_data   (head_wr_data),
      .head_ref_row   (head_ref_row),
      .head_ref_even  (head_ref_even),
      .head_valid_min (head_valid_min)
  );

  // --------------------------------------------------------------------------
  // One replica per tap
  // --------------------------------------------------------------------------
  genvar tap;
  generate
    for (tap = 0; tap < HCE_TAPS; tap = tap + 1) begin : gen_tap
      hce_delay_replica u_replica (
          .clk            (clk),
          .rst_n          (rst_n),
          .req_row        (tc_row[tap*HCE_ROW_ADDR_WIDTH+:HCE_ROW_ADDR_WIDTH]),
          .head_rows      (head_rows),
          .head_wr_bank_en(head_wr_bank_en),
          .head_wr_addr   (head_wr_addr),
          .head_wr_data   (head_wr_data),
          .head_ref_row   (head_ref_row),
          .head_ref_even  (head_ref_even),
          .head_valid_min (head_valid_min),
          .block          (mem_block[tap*HCE_BLOCK_WIDTH+:HCE_BLOCK_WIDTH]),
          .block_prev     (mem_block_prev[tap*HCE_BLOCK_WIDTH+:HCE_BLOCK_WIDTH])
      );
    end
  endgenerate

endmodule
