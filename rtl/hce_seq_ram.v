// ============================================================================
// hce_seq_ram.v  Scenario RAM banks, host access and fetch port
// ============================================================================

module hce_seq_ram #(
    parameter BANK_RECORDS = 128
) (
    clk,
    rst_n,
    host_write,
    host_write_bank,
    host_write_record,
    host_write_word,
    host_write_data,
    host_read,
    host_read_bank,
    host_read_record,
    host_read_word,
    host_read_done,
    host_read_data,
    fetch_req,
    fetch_bank,
    fetch_record,
    fetch_grant,
    fetch_data,
    shadow_last,
    shadow_change
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hce_params.vh"
  `include "hce_record.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DW = 32;
  localparam RW = HCE_REC_WIDTH;
  localparam RECORD_BITS = $clog2(BANK_RECORDS);

  // Reserved fields are not stored, so they read as zero
  localparam [RW-1:0] WORD_MASKS = {
    32'hFFFF_FFFF,  // TIME_HI
    32'hFFFF_FFFF,  // TIME_LO
    32'hFFFF_FFFF,  // RESERVED
    32'hFFFF_FFFF,  // POFFSET
    32'h000F_FFFF,  // OFFSET1
    32'h000F_FFFF,  // OFFSET0
    32'h0000_FFFF,  // RAMP
    32'hFFFF_FFFF,  // STEP_Q
    32'hFFFF_FFFF,  // STEP_I
    32'hFFFF_FFFF,  // GAIN
    32'hFFFF_FFFF,  // FREQ
    32'hFFFF_FFFF,  // PHASE
    32'hFFFF_FFFF,  // RATE
    32'h001F_FFFF,  // DELAY_HI
    32'hFFFF_FFFF,  // DELAY_LO
    32'hC00F_017F  // CONTROL
  };

  input wire clk;
  input wire rst_n;
  input wire host_write;
  input wire host_write_bank;
  input wire [RECORD_BITS-1:0] host_write_record;
  input wire [3:0] host_write_word;
  input wire [DW-1:0] host_write_data;
  input wire host_read;
  input wire host_read_bank;
  input wire [RECORD_BITS-1:0] host_read_record;
  input wire [3:0] host_read_word;
  output reg host_read_done;
  output reg [DW-1:0] host_read_data;
  input wire fetch_req;
  input wire fetch_bank;
  input wire [RECORD_BITS-1:0] fetch_record;
  output wire fetch_grant;
  output wire [RW-1:0] fetch_data;
  output wire [2*BANK_RECORDS-1:0] shadow_last;
  output wire [1:0] shadow_change;

  // ---------------------------------------------------------------------------
  // Read port use
  // ---------------------------------------------------------------------------
  // A host write reads its record in the decision clock, merges one word in
  // the next and stores it at the edge after. The host writes only banks it
  // owns and the fetch reads only banks the sequencer owns, so the two never
  // meet on a bank. A host read waits for a clock in which the fetch leaves
  // its bank alone.
  reg read_wait_q;
  reg read_bank_q;
  reg [RECORD_BITS-1:0] read_record_q;
  reg [3:0] read_word_q;

  wire read_pending = host_read | read_wait_q;
  wire read_bank = read_wait_q ? read_bank_q : host_read_bank;
  wire [RECORD_BITS-1:0] read_record = read_wait_q ? read_record_q : host_read_record;
  wire read_grant = read_pending & ~(fetch_req & (fetch_bank == read_bank)) &
      ~(host_write & (host_write_bank == read_bank));

  assign fetch_grant = fetch_req & ~(host_write & (host_write_bank == fetch_bank));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait_q <= 1'b0;
    end else begin
      read_wait_q <= read_pending & ~read_grant;
    end
  end

  always @(posedge clk) begin
    if (host_read) begin
      read_bank_q   <= host_read_bank;
      read_record_q <= host_read_record;
      read_word_q   <= host_read_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  reg merge_q;
  reg merge_bank_q;
  reg [RECORD_BITS-1:0] merge_record_q;
  reg [3:0] merge_word_q;
  reg [DW-1:0] merge_data_q;
  reg [RW-1:0] merged;

  wire [1:0] rd_en;
  wire [2*RECORD_BITS-1:0] rd_addr;
  wire [1:0] wr_en;
  wire [2*RW-1:0] rd_data;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire write_here = host_write && (host_write_bank == bank);
      wire read_here = read_grant && (read_bank == bank);
      wire fetch_here = fetch_grant && (fetch_bank == bank);

      assign rd_en[bank] = write_here | read_here | fetch_here;
      assign rd_addr[bank*RECORD_BITS+:RECORD_BITS] = write_here ? host_write_record :
          read_here ? read_record : fetch_record;
      assign wr_en[bank] = merge_q && (merge_bank_q == bank);

      hce_ram_1r1w #(
          .DEPTH(BANK_RECORDS),
          .WIDTH(RW)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en[bank]),
          .wr_addr(merge_record_q),
          .wr_data(merged),
          .rd_en  (rd_en[bank]),
          .rd_addr(rd_addr[bank*RECORD_BITS+:RECORD_BITS]),
          .rd_data(rd_data[bank*RW+:RW])
      );
    end
  endgenerate

  reg fetch_data_bank_q;
  reg read_data_q;
  reg read_data_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_q    <= 1'b0;
      host_read_done <= 1'b0;
    end else begin
      read_data_q    <= read_grant;
      host_read_done <= read_data_q;
    end
  end

  always @(posedge clk) begin
    if (fetch_grant) begin
      fetch_data_bank_q <= fetch_bank;
    end
    if (read_grant) begin
      read_data_bank_q <= read_bank;
    end
    if (read_data_q) begin
      host_read_data <= rd_data[read_data_bank_q*RW+read_word_q*DW+:DW];
    end
  end

  assign fetch_data = rd_data[fetch_data_bank_q*RW+:RW];

  // ---------------------------------------------------------------------------
  // Word merge
  // ---------------------------------------------------------------------------
  // Writes to one record in consecutive clocks meet a read at the edge of the
  // previous store, whose result is undefined, so the merge then starts from
  // the record stored at that edge. The match is registered with the write,
  // because the base select fans out to the whole record.
  reg follows_q;
  reg [RW-1:0] last_data_q;

  wire follows_next = merge_q && (merge_bank_q == host_write_bank) &&
      (merge_record_q == host_write_record);
  wire [RW-1:0] merge_base = follows_q ? last_data_q : rd_data[merge_bank_q*RW+:RW];

  integer word_index;
  always @(*) begin
    merged = merge_base;
    for (word_index = 0; word_index < HCE_REC_WORDS; word_index = word_index + 1) begin
      if (merge_word_q == word_index[3:0]) begin
        merged[word_index*DW+:DW] = merge_data_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_q   <= 1'b0;
      follows_q <= 1'b0;
    end else begin
      merge_q   <= host_write;
      follows_q <= follows_next;
    end
  end

  always @(posedge clk) begin
    if (host_write) begin
      merge_bank_q   <= host_write_bank;
      merge_record_q <= host_write_record;
      merge_word_q   <= host_write_word;
      merge_data_q   <= host_write_data & WORD_MASKS[host_write_word*DW+:DW];
    end
    if (merge_q) begin
      last_data_q <= merged;
    end
  end

  // ---------------------------------------------------------------------------
  // LAST_GROUP flags
  // ---------------------------------------------------------------------------
  // Updated by a CONTROL word write at its decision, one clock before the
  // RAM holds it, so arming never waits for the RAM.
  reg [2*BANK_RECORDS-1:0] shadow_q;

  wire control_write = host_write && (host_write_word == HCE_W_CONTROL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= {(2 * BANK_RECORDS) {1'b0}};
    end else if (control_write) begin
      shadow_q[{host_write_bank, host_write_record}] <= host_write_data[HCE_C_LAST_GROUP];
    end
  end

  assign shadow_last   = shadow_q;
  assign shadow_change = {control_write & host_write_bank, control_write & ~host_write_bank};

endmodule
