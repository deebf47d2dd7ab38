// ============================================================================
// hce_noise_mrg_step.v  Eight-stage five-term sum modulo 2^31 - 1
// ============================================================================

module hce_noise_mrg_step #(
    parameter [5*31-1:0] COEF = {5{31'd0}}
) (
    clk,
    load,
    load_value,
    history,
    value
);

  // verilog_format: off
  localparam TAPS       = 5;
  localparam WIDTH      = 31;
  localparam PART       = 16;
  localparam HIGH       = WIDTH - PART;
  localparam TERMS      = 4 * TAPS;
  localparam TERM_WIDTH = 32;
  localparam S2_WIDTH   = TERM_WIDTH + 1;
  localparam S3_WIDTH   = TERM_WIDTH + 2;
  localparam S4_WIDTH   = TERM_WIDTH + 3;
  localparam S5_WIDTH   = TERM_WIDTH + 4;
  localparam SUM_WIDTH  = TERM_WIDTH + 5;
  localparam [WIDTH-1:0] MODULUS = {WIDTH{1'b1}};
  // verilog_format: on

  input wire clk;
  input wire load;
  input wire [WIDTH-1:0] load_value;
  input wire [TAPS*WIDTH-1:0] history;
  output reg [WIDTH-1:0] value;

  // ==========================================================================
  // Stage 1: partial products folded to 32 bits
  // ==========================================================================
  // Modulo 2^31 - 1 a product with 2^16 is a 31-bit rotation and a product
  // with 2^32 is a shift by one, so every partial product becomes one term
  // below 2^32 without an add.
  reg [TERMS*TERM_WIDTH-1:0] term_s1;

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      wire [  PART-1:0] x_low = history[tap*WIDTH+:PART];
      wire [  HIGH-1:0] x_high = history[tap*WIDTH+PART+:HIGH];
      wire [  PART-1:0] c_low = COEF[tap*WIDTH+:PART];
      wire [  HIGH-1:0] c_high = COEF[tap*WIDTH+PART+:HIGH];
      wire [2*PART-1:0] low_low = x_low * c_low;
      wire [ WIDTH-1:0] low_high = x_low * c_high;
      wire [ WIDTH-1:0] high_low = x_high * c_low;
      wire [2*HIGH-1:0] high_high = x_high * c_high;

      always @(posedge clk) begin
        term_s1[(4*tap+0)*TERM_WIDTH+:TERM_WIDTH] <= low_low;
        term_s1[(4*tap+1)*TERM_WIDTH+:TERM_WIDTH] <= {
          1'b0, low_high[HIGH-1:0], low_high[WIDTH-1:HIGH]
        };
        term_s1[(4*tap+2)*TERM_WIDTH+:TERM_WIDTH] <= {
          1'b0, high_low[HIGH-1:0], high_low[WIDTH-1:HIGH]
        };
        term_s1[(4*tap+3)*TERM_WIDTH+:TERM_WIDTH] <= {1'b0, high_high, 1'b0};
      end
    end
  endgenerate

  // ==========================================================================
  // Stages 2 to 6: adder tree, 20 terms to one
  // ==========================================================================
  reg [10*S2_WIDTH-1:0] sum_s2;
  reg [ 5*S3_WIDTH-1:0] sum_s3;
  reg [ 3*S4_WIDTH-1:0] sum_s4;
  reg [ 2*S5_WIDTH-1:0] sum_s5;
  reg [  SUM_WIDTH-1:0] sum_s6;

  genvar pair;
  generate
    for (pair = 0; pair < 10; pair = pair + 1) begin : g_s2
      always @(posedge clk) begin
        sum_s2[pair*S2_WIDTH+:S2_WIDTH] <= {1'b0, term_s1[2*pair*TERM_WIDTH+:TERM_WIDTH]} +
                                           {1'b0, term_s1[(2*pair+1)*TERM_WIDTH+:TERM_WIDTH]};
      end
    end

    for (pair = 0; pair < 5; pair = pair + 1) begin : g_s3
      always @(posedge clk) begin
        sum_s3[pair*S3_WIDTH+:S3_WIDTH] <= {1'b0, sum_s2[2*pair*S2_WIDTH+:S2_WIDTH]} +
                                           {1'b0, sum_s2[(2*pair+1)*S2_WIDTH+:S2_WIDTH]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    sum_s4[0*S4_WIDTH+:S4_WIDTH] <= {1'b0, sum_s3[0*S3_WIDTH+:S3_WIDTH]} +
                                    {1'b0, sum_s3[1*S3_WIDTH+:S3_WIDTH]};
    sum_s4[1*S4_WIDTH+:S4_WIDTH] <= {1'b0, sum_s3[2*S3_WIDTH+:S3_WIDTH]} +
                                    {1'b0, sum_s3[3*S3_WIDTH+:S3_WIDTH]};
    sum_s4[2*S4_WIDTH+:S4_WIDTH] <= {1'b0, sum_s3[4*S3_WIDTH+:S3_WIDTH]};
    sum_s5[0*S5_WIDTH+:S5_WIDTH] <= {1'b0, sum_s4[0*S4_WIDTH+:S4_WIDTH]} +
                                    {1'b0, sum_s4[1*S4_WIDTH+:S4_WIDTH]};
    sum_s5[1*S5_WIDTH+:S5_WIDTH] <= {1'b0, sum_s4[2*S4_WIDTH+:S4_WIDTH]};
    sum_s6 <= {1'b0, sum_s5[0*S5_WIDTH+:S5_WIDTH]} + {1'b0, sum_s5[1*S5_WIDTH+:S5_WIDTH]};
  end

  // ==========================================================================
  // Stage 7: fold the bits above 2^31
  // ==========================================================================
  reg [WIDTH:0] fold_s7;

  always @(posedge clk) begin
    fold_s7 <= {1'b0, sum_s6[WIDTH-1:0]} + {{(2 * WIDTH - SUM_WIDTH + 1) {1'b0}}, sum_s6[SUM_WIDTH-1:WIDTH]};
  end

  // ==========================================================================
  // Stage 8: canonical residue
  // ==========================================================================
  // With a carry out of the fold the low part is at most 62, so adding the
  // carry back never reaches the modulus. Without a carry only the modulus
  // itself has to become zero.
  wire [WIDTH-1:0] fold_low = fold_s7[WIDTH-1:0];
  wire [WIDTH-1:0] residue = fold_s7[WIDTH] ? fold_low + 1'b1 :
                             (fold_low == MODULUS) ? {WIDTH{1'b0}} : fold_low;

  always @(posedge clk) begin
    value <= load ? load_value : residue;
  end

endmodule
