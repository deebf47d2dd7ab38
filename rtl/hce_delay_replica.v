// ============================================================================
// hce_delay_replica.v  Row banks and block read of one tap
// ============================================================================

module hce_delay_replica (
    clk,
    rst_n,
    req_row,
    head_rows,
    head_wr_bank_en,
    head_wr_addr,
    head_wr_data,
    head_ref_row,
    head_ref_even,
    head_valid_min,
    block,
    block_prev
);

  `include "hce_params.vh"

  localparam ROW_WIDTH = HCE_ROW_SAMPLES * HCE_SAMPLE_WIDTH;
  localparam BANK_BITS = 3;
  localparam BANK_ADDR_WIDTH = 7;
  localparam RING_ROW_BITS = BANK_BITS + BANK_ADDR_WIDTH;
  localparam VALID_MIN_WIDTH = 12;
  localparam OFFSET_WIDTH = HCE_ROW_ADDR_WIDTH + 1;

  // Row offsets of each source
  localparam signed [OFFSET_WIDTH-1:0] HEAD_FIRST = 0;
  localparam signed [OFFSET_WIDTH-1:0] HEAD_LAST = HCE_BANKS - 1;
  localparam signed [OFFSET_WIDTH-1:0] STAGE_ROW = -1;
  localparam signed [OFFSET_WIDTH-1:0] RING_FIRST = -(HCE_BANKS * HCE_BANK_ROWS);
  localparam signed [OFFSET_WIDTH-1:0] RING_LAST = -1;

  input wire clk;
  input wire rst_n;
  input wire [HCE_ROW_ADDR_WIDTH-1:0] req_row;
  input wire [HCE_BANKS*ROW_WIDTH-1:0] head_rows;
  input wire [HCE_BANKS-1:0] head_wr_bank_en;
  input wire [BANK_ADDR_WIDTH-1:0] head_wr_addr;
  input wire [ROW_WIDTH-1:0] head_wr_data;
  input wire [HCE_ROW_ADDR_WIDTH-1:0] head_ref_row;
  input wire head_ref_even;
  input wire [VALID_MIN_WIDTH-1:0] head_valid_min;
  output wire [HCE_BLOCK_WIDTH-1:0] block;
  output wire [HCE_BLOCK_WIDTH-1:0] block_prev;

  // --------------------------------------------------------------------------
  // Request offset
  // --------------------------------------------------------------------------
  reg [     RING_ROW_BITS-1:0] row_s1;
  reg [HCE_ROW_ADDR_WIDTH-1:0] offset_s1;
  reg                          even_s1;
  reg [   VALID_MIN_WIDTH-1:0] valid_min_s1;

  always @(posedge clk) begin
    row_s1       <= req_row[RING_ROW_BITS-1:0];
    offset_s1    <= req_row - head_ref_row;
    even_s1      <= head_ref_even;
    valid_min_s1 <= head_valid_min;
  end

  // --------------------------------------------------------------------------
  // Bank decode
  // --------------------------------------------------------------------------
  // Block row j is row req_row + j, which sits in bank (req_row + j) mod 8.
  wire signed [             OFFSET_WIDTH-1:0] offset_wide;
  wire signed [             OFFSET_WIDTH-1:0] valid_min_wide;
  wire        [                HCE_BANKS-1:0] rd_en;
  wire        [                HCE_BANKS-1:0] head_sel;
  wire        [                HCE_BANKS-1:0] stage_sel;
  wire        [HCE_BANKS*BANK_ADDR_WIDTH-1:0] rd_addr;
  wire        [                HCE_BANKS-1:0] row_valid;
  wire        [                HCE_BANKS-1:0] lower_banks;

  assign offset_wide = {offset_s1[HCE_ROW_ADDR_WIDTH-1], offset_s1};
  assign valid_min_wide = {
    {(OFFSET_WIDTH - VALID_MIN_WIDTH) {valid_min_s1[VALID_MIN_WIDTH-1]}}, valid_min_s1
  };

  // Banks below the bank of the first block row hold rows of the next ring
  // address.
  assign lower_banks = ~({HCE_BANKS{1'b1}} << row_s1[BANK_BITS-1:0]);

  genvar bank;
  generate
    for (bank = 0; bank < HCE_BANKS; bank = bank + 1) begin : gen_decode
      wire        [   BANK_BITS-1:0] block_index;
      wire signed [OFFSET_WIDTH-1:0] bank_offset;

      assign block_index = bank[BANK_BITS-1:0] - row_s1[BANK_BITS-1:0];
      assign bank_offset = offset_wide + $signed(
          {{(OFFSET_WIDTH - BANK_BITS) {1'b0}}, block_index}
      );

      assign head_sel[bank] = (bank_offset >= HEAD_FIRST) && (bank_offset <= HEAD_LAST);
      assign stage_sel[bank] = (bank_offset == STAGE_ROW) && even_s1;

      // A ring row is read only when no write can hit its slot in the same
      // clock, because the macro returns an undefined word then.
      assign rd_en[bank] = (bank_offset >= RING_FIRST) && (bank_offset <= RING_LAST) &&
          !stage_sel[bank];

      assign rd_addr[bank*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH] = row_s1[RING_ROW_BITS-1:BANK_BITS] +
          {{(BANK_ADDR_WIDTH - 1) {1'b0}}, lower_banks[bank]};
    end
  endgenerate

  genvar block_row;
  generate
    for (block_row = 0; block_row < HCE_BANKS; block_row = block_row + 1) begin : gen_valid
      wire signed [OFFSET_WIDTH-1:0] row_offset;

      assign row_offset = offset_wide + $signed(
          {{(OFFSET_WIDTH - BANK_BITS) {1'b0}}, block_row[BANK_BITS-1:0]}
      );
      assign row_valid[block_row] = (row_offset >= valid_min_wide);
    end
  endgenerate

  reg [                HCE_BANKS-1:0] rd_en_s2;
  reg [HCE_BANKS*BANK_ADDR_WIDTH-1:0] rd_addr_s2;
  reg [                HCE_BANKS-1:0] head_sel_s2;
  reg [                HCE_BANKS-1:0] stage_sel_s2;
  reg [                BANK_BITS-1:0] rotate_s2;
  reg [                HCE_BANKS-1:0] row_valid_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_s2 <= {HCE_BANKS{1'b0}};
    end else begin
      rd_en_s2 <= rd_en;
    end
  end

  always @(posedge clk) begin
    rd_addr_s2   <= rd_addr;
    head_sel_s2  <= head_sel;
    stage_sel_s2 <= stage_sel;
    rotate_s2    <= row_s1[BANK_BITS-1:0];
    row_valid_s2 <= row_valid;
  end

  // --------------------------------------------------------------------------
  // Macro read
  // --------------------------------------------------------------------------
  wire [HCE_BANKS*ROW_WIDTH-1:0] ram_rd_data;
  reg  [          HCE_BANKS-1:0] head_sel_s3;
  reg  [          HCE_BANKS-1:0] stage_sel_s3;
  reg  [          BANK_BITS-1:0] rotate_s3;
  reg  [          HCE_BANKS-1:0] row_valid_s3;

  generate
    for (bank = 0; bank < HCE_BANKS; bank = bank + 1) begin : gen_bank
      hce_ram_1r1w #(
          .DEPTH(HCE_BANK_ROWS),
          .WIDTH(ROW_WIDTH)
      ) u_ram (
          .clk    (clk),
          .wr_en  (head_wr_bank_en[bank]),
          .wr_addr(head_wr_addr),
          .wr_data(head_wr_data),
          .rd_en  (rd_en_s2[bank]),
          .rd_addr(rd_addr_s2[bank*BANK_ADDR_WIDTH+:BANK_ADDR_WIDTH]),
          .rd_data(ram_rd_data[bank*ROW_WIDTH+:ROW_WIDTH])
      );
    end
  endgenerate

  always @(posedge clk) begin
    head_sel_s3  <= head_sel_s2;
    stage_sel_s3 <= stage_sel_s2;
    rotate_s3    <= rotate_s2;
    row_valid_s3 <= row_valid_s2;
  end

  // --------------------------------------------------------------------------
  // Merge
  // --------------------------------------------------------------------------
  reg [HCE_BANKS*ROW_WIDTH-1:0] merged_s4;
  reg [          BANK_BITS-1:0] rotate_s4;
  reg [          HCE_BANKS-1:0] row_valid_s4;

  generate
    for (bank = 0; bank < HCE_BANKS; bank = bank + 1) begin : gen_merge
      always @(posedge clk) begin
        if (head_sel_s3[bank]) begin
          merged_s4[bank*ROW_WIDTH+:ROW_WIDTH] <= head_rows[bank*ROW_WIDTH+:ROW_WIDTH];
        end else if (stage_sel_s3[bank]) begin
          merged_s4[bank*ROW_WIDTH+:ROW_WIDTH] <= head_wr_data;
        end else begin
          merged_s4[bank*ROW_WIDTH+:ROW_WIDTH] <= ram_rd_data[bank*ROW_WIDTH+:ROW_WIDTH];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    rotate_s4    <= rotate_s3;
    row_valid_s4 <= row_valid_s3;
  end

  // --------------------------------------------------------------------------
  // Block order and zero mask
  // --------------------------------------------------------------------------
  reg [HCE_BLOCK_WIDTH-1:0] block_q;
  reg [HCE_BLOCK_WIDTH-1:0] block_prev_q;

  generate
    for (block_row = 0; block_row < HCE_BANKS; block_row = block_row + 1) begin : gen_rotate
      wire [BANK_BITS-1:0] source_bank;

      assign source_bank = rotate_s4 + block_row[BANK_BITS-1:0];

      always @(posedge clk) begin
        block_q[block_row*ROW_WIDTH+:ROW_WIDTH] <=
            merged_s4[source_bank*ROW_WIDTH+:ROW_WIDTH] & {ROW_WIDTH{row_valid_s4[block_row]}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    block_prev_q <= block_q;
  end

  assign block = block_q;
  assign block_prev = block_prev_q;

endmodule
