// ============================================================================
// hce_delay_head.v  Input register, head buffer and macro write feed
// ============================================================================

module hce_delay_head (
    clk,
    rst_n,
    adc_i,
    adc_q,
    head_rows,
    head_wr_bank_en,
    head_wr_addr,
    head_wr_data,
    head_ref_row,
    head_ref_even,
    head_valid_min
);

  `include "hce_params.vh"

  localparam WORD_WIDTH = HCE_LANES * HCE_SAMPLE_WIDTH;
  localparam ROW_WIDTH = HCE_ROW_SAMPLES * HCE_SAMPLE_WIDTH;
  localparam HEAD_ROWS = HCE_BANKS;
  localparam HEAD_SAMPLES = HEAD_ROWS * HCE_ROW_SAMPLES;
  localparam HEAD_WORDS = HEAD_SAMPLES / HCE_LANES;
  localparam HEAD_WORD_BITS = 4;
  localparam BANK_BITS = 3;
  localparam ROW_SAMPLE_BITS = 3;
  localparam BANK_ADDR_WIDTH = 7;
  localparam RING_ROW_BITS = BANK_BITS + BANK_ADDR_WIDTH;
  localparam WORD_INDEX_WIDTH = HCE_ROW_ADDR_WIDTH + 1;
  localparam FILL_WIDTH = 14;
  localparam FILL_MAX = (1 << FILL_WIDTH) - HCE_LANES;
  localparam VALID_MIN_WIDTH = 12;

  // Row offsets behind the newest word
  localparam REF_ROW_BACK = 6;
  localparam LEAVE_ROW_BACK = 7;
  localparam REF_VALID_ROWS = 7;

  input wire clk;
  input wire rst_n;
  input wire [HCE_ADC_BUS_WIDTH-1:0] adc_i;
  input wire [HCE_ADC_BUS_WIDTH-1:0] adc_q;
  output wire [HEAD_ROWS*ROW_WIDTH-1:0] head_rows;
  output wire [HCE_BANKS-1:0] head_wr_bank_en;
  output wire [BANK_ADDR_WIDTH-1:0] head_wr_addr;
  output wire [ROW_WIDTH-1:0] head_wr_data;
  output wire [HCE_ROW_ADDR_WIDTH-1:0] head_ref_row;
  output wire head_ref_even;
  output wire [VALID_MIN_WIDTH-1:0] head_valid_min;

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  wire [WORD_WIDTH-1:0] adc_word;
  reg  [WORD_WIDTH-1:0] in_word_q;

  genvar lane;
  generate
    for (lane = 0; lane < HCE_LANES; lane = lane + 1) begin : gen_lane
      assign adc_word[lane*HCE_SAMPLE_WIDTH+:HCE_SAMPLE_WIDTH] = {
        adc_q[lane*HCE_ADC_WIDTH+:HCE_ADC_WIDTH], adc_i[lane*HCE_ADC_WIDTH+:HCE_ADC_WIDTH]
      };
    end
  endgenerate

  always @(posedge clk) begin
    in_word_q <= adc_word;
  end

  // --------------------------------------------------------------------------
  // Word index and fill count
  // --------------------------------------------------------------------------
  // The index resets to all ones so that it reads zero when word 0 is taken
  // at E(0). The fill count holds the samples taken since reset.
  reg [WORD_INDEX_WIDTH-1:0] in_index_q;
  reg [      FILL_WIDTH-1:0] fill_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_index_q <= {WORD_INDEX_WIDTH{1'b1}};
      fill_q     <= {FILL_WIDTH{1'b0}};
    end else begin
      in_index_q <= in_index_q + 1'b1;
      if (fill_q != FILL_MAX[FILL_WIDTH-1:0]) begin
        fill_q <= fill_q + HCE_LANES[FILL_WIDTH-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Head buffer
  // --------------------------------------------------------------------------
  // Slot b holds the newest row whose index is b modulo 8, so word n lands in
  // half-slot n mod 16 one clock after it is taken.
  reg [HEAD_ROWS*ROW_WIDTH-1:0] head_q;

  genvar half;
  generate
    for (half = 0; half < HEAD_WORDS; half = half + 1) begin : gen_half
      always @(posedge clk) begin
        if (in_index_q[HEAD_WORD_BITS-1:0] == half) begin
          head_q[half*WORD_WIDTH+:WORD_WIDTH] <= in_word_q;
        end
      end
    end
  endgenerate

  assign head_rows = head_q;

  // --------------------------------------------------------------------------
  // Macro write feed
  // --------------------------------------------------------------------------
  // Row r is copied out at E(2r + 16), the last edge before its slot is
  // reused, and written at E(2r + 17). Rows from before the reset are never
  // written, so a request in the first clocks cannot meet a write.
  wire [  RING_ROW_BITS-1:0] leave_row;
  wire                       leave_now;
  reg  [      HCE_BANKS-1:0] wr_bank_en_q;
  reg  [BANK_ADDR_WIDTH-1:0] wr_addr_q;
  reg  [      ROW_WIDTH-1:0] wr_data_q;

  assign leave_row = in_index_q[RING_ROW_BITS:1] - LEAVE_ROW_BACK[RING_ROW_BITS-1:0];
  assign leave_now = in_index_q[0] && (fill_q >= HEAD_SAMPLES[FILL_WIDTH-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_bank_en_q <= {HCE_BANKS{1'b0}};
      wr_addr_q    <= {BANK_ADDR_WIDTH{1'b0}};
    end else if (leave_now) begin
      wr_bank_en_q <= {{(HCE_BANKS - 1) {1'b0}}, 1'b1} << leave_row[BANK_BITS-1:0];
      wr_addr_q    <= leave_row[BANK_BITS+:BANK_ADDR_WIDTH];
    end else begin
      wr_bank_en_q <= {HCE_BANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (leave_now) begin
      wr_data_q <= head_q[leave_row[BANK_BITS-1:0]*ROW_WIDTH+:ROW_WIDTH];
    end
  end

  assign head_wr_bank_en = wr_bank_en_q;
  assign head_wr_addr    = wr_addr_q;
  assign head_wr_data    = wr_data_q;

  // --------------------------------------------------------------------------
  // Request reference
  // --------------------------------------------------------------------------
  // For a row request taken at the next edge, head_ref_row is the oldest row
  // that the head still holds when the macros are read, and the write feed
  // holds the row before it when head_ref_even is set. A row at offset d from
  // head_ref_row was written since reset when d >= head_valid_min.
  wire [VALID_MIN_WIDTH-1:0] rows_started;

  // Rows started is the fill count divided by 8 and rounded up, the count
  // being a multiple of 4.

  assign head_ref_row = in_index_q[WORD_INDEX_WIDTH-1:1] - REF_ROW_BACK[HCE_ROW_ADDR_WIDTH-1:0];
  assign head_ref_even = ~in_index_q[0];
  assign rows_started = {1'b0, fill_q[FILL_WIDTH-1:ROW_SAMPLE_BITS]} +
      {{(VALID_MIN_WIDTH - 1) {1'b0}}, fill_q[ROW_SAMPLE_BITS-1]};
  assign head_valid_min = REF_VALID_ROWS[VALID_MIN_WIDTH-1:0] - rows_started;

endmodule
