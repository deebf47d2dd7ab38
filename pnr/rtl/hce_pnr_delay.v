// ============================================================================
// hce_pnr_delay.v  Delay memory head with one replica, for layout
// ============================================================================

module hce_pnr_delay (
    clk,
    rst_n,
    adc_i,
    adc_q,
    req_row,
    block,
    block_prev
);

  `include "hce_params.vh"

  localparam ROW_WIDTH = HCE_ROW_SAMPLES * HCE_SAMPLE_WIDTH;
  localparam BANK_ADDR_WIDTH = 7;
  localparam VALID_MIN_WIDTH = 12;

  input wire clk;
  input wire rst_n;
  input wire [HCE_ADC_BUS_WIDTH-1:0] adc_i;
  input wire [HCE_ADC_BUS_WIDTH-1:0] adc_q;
  input wire [HCE_ROW_ADDR_WIDTH-1:0] req_row;
  output wire [HCE_BLOCK_WIDTH-1:0] block;
  output wire [HCE_BLOCK_WIDTH-1:0] block_prev;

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

  hce_delay_replica u_replica (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_row        (req_row),
      .head_rows      (head_rows),
      .head_wr_bank_en(head_wr_bank_en),
      .head_wr_addr   (head_wr_addr),
      .head_wr_data   (head_wr_data),
      .head_ref_row   (head_ref_row),
      .head_ref_even  (head_ref_even),
      .head_valid_min (head_valid_min),
      .block          (block),
      .block_prev     (block_prev)
  );

endmodule
