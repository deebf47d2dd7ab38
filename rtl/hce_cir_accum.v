// ============================================================================
// hce_cir_accum.v  Accumulation memory and its read-modify-write
// ============================================================================

module hce_cir_accum (
    clk,
    rst_n,
    adc_i,
    adc_q,
    acc_valid,
    acc_first,
    acc_word,
    flush,
    corr_rd_en,
    corr_rd_addr,
    corr_rd_data
);

  `include "hce_cir_params.vh"

  localparam ADC_BUS = HCE_CIR_LANES * HCE_CIR_ADC_WIDTH;
  localparam LANE_WIDTH = 2 * HCE_CIR_ACC_WIDTH;
  localparam EXTEND = HCE_CIR_ACC_WIDTH - HCE_CIR_ADC_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire [ADC_BUS-1:0] adc_i;
  input wire [ADC_BUS-1:0] adc_q;
  input wire acc_valid;
  input wire acc_first;
  input wire [HCE_CIR_WORD_BITS-1:0] acc_word;
  input wire flush;
  input wire corr_rd_en;
  input wire [HCE_CIR_WORD_BITS-1:0] corr_rd_addr;
  output wire [HCE_CIR_ACC_WORD_WIDTH-1:0] corr_rd_data;

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  reg [ADC_BUS-1:0] sample_i_s0;
  reg [ADC_BUS-1:0] sample_q_s0;

  always @(posedge clk) begin
    sample_i_s0 <= adc_i;
    sample_q_s0 <= adc_q;
  end

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  // The first symbol is written without a read, so the memory needs no clear
  // and its reset contents are never read.
  wire                         rmw_rd_en = acc_valid && !acc_first;
  wire                         ram_rd_en = rmw_rd_en || corr_rd_en;
  wire [HCE_CIR_WORD_BITS-1:0] ram_rd_addr = corr_rd_en ? corr_rd_addr : acc_word;

  // --------------------------------------------------------------------------
  // Write pipeline
  // --------------------------------------------------------------------------
  reg                          valid_s1;
  reg                          valid_s2;
  reg                          wr_en_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      wr_en_s3 <= 1'b0;
    end else begin
      valid_s1 <= acc_valid && !flush;
      valid_s2 <= valid_s1 && !flush;
      wr_en_s3 <= valid_s2 && !flush;
    end
  end

  reg                         first_s1;
  reg [HCE_CIR_WORD_BITS-1:0] word_s1;
  reg [HCE_CIR_WORD_BITS-1:0] word_s2;
  reg [HCE_CIR_WORD_BITS-1:0] wr_addr_s3;
  reg [          ADC_BUS-1:0] sample_i_s1;
  reg [          ADC_BUS-1:0] sample_q_s1;
  reg [          ADC_BUS-1:0] sample_i_s2;
  reg [          ADC_BUS-1:0] sample_q_s2;

  always @(posedge clk) begin
    first_s1    <= acc_first;
    word_s1     <= acc_word;
    sample_i_s1 <= sample_i_s0;
    sample_q_s1 <= sample_q_s0;
    word_s2     <= word_s1;
    sample_i_s2 <= sample_i_s1;
    sample_q_s2 <= sample_q_s1;
    wr_addr_s3  <= word_s2;
  end

  // The first-symbol flag masks all 192 read data bits, so each part takes
  // its own copy, kept through synthesis.
  (* keep *) reg [2*HCE_CIR_LANES-1:0] first_s2;

  always @(posedge clk) begin
    first_s2 <= {(2 * HCE_CIR_LANES) {first_s1}};
  end

  // --------------------------------------------------------------------------
  // Memory
  // --------------------------------------------------------------------------
  wire [HCE_CIR_ACC_WORD_WIDTH-1:0] ram_rd_data;
  reg  [HCE_CIR_ACC_WORD_WIDTH-1:0] rd_data_s2;
  reg  [HCE_CIR_ACC_WORD_WIDTH-1:0] wr_data_s3;

  hce_ram_1r1w #(
      .DEPTH(HCE_CIR_WORDS),
      .WIDTH(HCE_CIR_ACC_WORD_WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en_s3),
      .wr_addr(wr_addr_s3),
      .wr_data(wr_data_s3),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  always @(posedge clk) begin
    rd_data_s2 <= ram_rd_data;
  end

  assign corr_rd_data = rd_data_s2;

  // --------------------------------------------------------------------------
  // Sums
  // --------------------------------------------------------------------------
  // The read data of a first-symbol word is whatever the port last held, so
  // it is masked rather than trusted.
  wire [HCE_CIR_ACC_WORD_WIDTH-1:0] sum_s2;

  genvar lane;
  generate
    for (lane = 0; lane < HCE_CIR_LANES; lane = lane + 1) begin : gen_lane
      wire [HCE_CIR_ADC_WIDTH-1:0] in_i = sample_i_s2[lane*HCE_CIR_ADC_WIDTH+:HCE_CIR_ADC_WIDTH];
      wire [HCE_CIR_ADC_WIDTH-1:0] in_q = sample_q_s2[lane*HCE_CIR_ADC_WIDTH+:HCE_CIR_ADC_WIDTH];
      wire [HCE_CIR_ACC_WIDTH-1:0] read_i = rd_data_s2[lane*LANE_WIDTH+:HCE_CIR_ACC_WIDTH];
      wire [HCE_CIR_ACC_WIDTH-1:0] read_q = rd_data_s2[lane*LANE_WIDTH+HCE_CIR_ACC_WIDTH+:HCE_CIR_ACC_WIDTH];
      wire [HCE_CIR_ACC_WIDTH-1:0] old_i = read_i & {HCE_CIR_ACC_WIDTH{!first_s2[2*lane]}};
      wire [HCE_CIR_ACC_WIDTH-1:0] old_q = read_q & {HCE_CIR_ACC_WIDTH{!first_s2[2*lane+1]}};

      assign sum_s2[lane*LANE_WIDTH+:HCE_CIR_ACC_WIDTH] =
          old_i + {{EXTEND{in_i[HCE_CIR_ADC_WIDTH-1]}}, in_i};
      assign sum_s2[lane*LANE_WIDTH+HCE_CIR_ACC_WIDTH+:HCE_CIR_ACC_WIDTH] =
          old_q + {{EXTEND{in_q[HCE_CIR_ADC_WIDTH-1]}}, in_q};
    end
  endgenerate

  always @(posedge clk) begin
    wr_data_s3 <= sum_s2;
  end

endmodule
