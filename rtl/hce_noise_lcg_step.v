// ============================================================================
// hce_noise_lcg_step.v  Four-stage affine step modulo 2^64
// ============================================================================

module hce_noise_lcg_step #(
    parameter [63:0] MULT = 64'd1,
    parameter [63:0] ADD  = 64'd0
) (
    clk,
    load,
    load_value,
    state
);

  // verilog_format: off
  localparam PART       = 16;
  localparam PRODUCT    = 2 * PART;
  localparam WORD       = 32;
  localparam LOW_WIDTH  = WORD + 2;
  // verilog_format: on

  input wire clk;
  input wire load;
  input wire [63:0] load_value;
  output reg [63:0] state;

  // ==========================================================================
  // Stage 1: 16 x 16 partial products of the low 64 bits
  // ==========================================================================
  // Product (i, j) is state part i times MULT part j and has the weight
  // 2^(16 (i + j)). Products of weight 2^48 keep only their low half.
  wire [PART-1:0] x0 = state[0*PART+:PART];
  wire [PART-1:0] x1 = state[1*PART+:PART];
  wire [PART-1:0] x2 = state[2*PART+:PART];
  wire [PART-1:0] x3 = state[3*PART+:PART];

  reg [PRODUCT-1:0] p00_s1;
  reg [PRODUCT-1:0] p01_s1;
  reg [PRODUCT-1:0] p10_s1;
  reg [PRODUCT-1:0] p02_s1;
  reg [PRODUCT-1:0] p11_s1;
  reg [PRODUCT-1:0] p20_s1;
  reg [PART-1:0] p03_s1;
  reg [PART-1:0] p12_s1;
  reg [PART-1:0] p21_s1;
  reg [PART-1:0] p30_s1;

  always @(posedge clk) begin
    p00_s1 <= x0 * MULT[0*PART+:PART];
    p01_s1 <= x0 * MULT[1*PART+:PART];
    p10_s1 <= x1 * MULT[0*PART+:PART];
    p02_s1 <= x0 * MULT[2*PART+:PART];
    p11_s1 <= x1 * MULT[1*PART+:PART];
    p20_s1 <= x2 * MULT[0*PART+:PART];
    p03_s1 <= x0 * MULT[3*PART+:PART];
    p12_s1 <= x1 * MULT[2*PART+:PART];
    p21_s1 <= x2 * MULT[1*PART+:PART];
    p30_s1 <= x3 * MULT[0*PART+:PART];
  end

  // ==========================================================================
  // Stage 2: pairs of terms per word
  // ==========================================================================
  // The weight 2^16 products split at bit 32. Their high halves share a word
  // with a weight 2^48 sum, so they are joined without an add.
  reg [  WORD:0] low_a_s2;
  reg [  WORD:0] low_b_s2;
  reg [WORD-1:0] high_a_s2;
  reg [WORD-1:0] high_b_s2;
  reg [WORD-1:0] high_c_s2;
  reg [WORD-1:0] high_d_s2;

  always @(posedge clk) begin
    low_a_s2  <= {1'b0, p00_s1} + {1'b0, p01_s1[PART-1:0], {PART{1'b0}}};
    low_b_s2  <= {1'b0, p10_s1[PART-1:0], {PART{1'b0}}} + {1'b0, ADD[WORD-1:0]};
    high_a_s2 <= p02_s1 + p11_s1;
    high_b_s2 <= p20_s1 + ADD[2*WORD-1:WORD];
    high_c_s2 <= {p03_s1 + p12_s1, p01_s1[PRODUCT-1:PART]};
    high_d_s2 <= {p21_s1 + p30_s1, p10_s1[PRODUCT-1:PART]};
  end

  // ==========================================================================
  // Stage 3: word sums
  // ==========================================================================
  reg [LOW_WIDTH-1:0] low_s3;
  reg [WORD-1:0] high_ab_s3;
  reg [WORD-1:0] high_cd_s3;

  always @(posedge clk) begin
    low_s3     <= {1'b0, low_a_s2} + {1'b0, low_b_s2};
    high_ab_s3 <= high_a_s2 + high_b_s2;
    high_cd_s3 <= high_c_s2 + high_d_s2;
  end

  // ==========================================================================
  // Stage 4: state, with the low word carry
  // ==========================================================================
  wire [WORD-1:0] high_sum = high_ab_s3 + high_cd_s3 + {{(WORD - 2) {1'b0}}, low_s3[LOW_WIDTH-1:WORD]};

  always @(posedge clk) begin
    state <= load ? load_value : {high_sum, low_s3[WORD-1:0]};
  end

endmodule
