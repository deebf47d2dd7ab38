// ============================================================================
// hce_seq_ram.v  Scenario RAM banks, host access and fetch port
// ============================================================================

module hce_seq_ram #(
    parameter BANK_RECORDS = 128
) (
    clk,
    rst_n,
    host_start,
    host_write,
    host_bank,
    host_record,
    host_word,
    host_wdata,
    host_done,
    host_rdata,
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
  input wire host_start;
  input wire host_write;
  input wire host_bank;
  input wire [RECORD_BITS-1:0] host_record;
  input wire [3:0] host_word;
  input wire [DW-1:0] host_wdata;
  output wire host_done;
  output wire [DW-1:0] host_rdata;
  input wire fetch_req;
  input wire fetch_bank;
  input wire [RECORD_BITS-1:0] fetch_record;
  output wire fetch_grant;
  output wire [RW-1:0] fetch_data;
  output wire [2*BANK_RECORDS-1:0] shadow_last;
  output wire [1:0] shadow_change;

  // ---------------------------------------------------------------------------
  // Host request hold
  // ---------------------------------------------------------------------------
  reg host_wait_q;
  reg host_write_q;
  reg host_bank_q;
  reg [RECORD_BITS-1:0] host_record_q;
  reg [3:0] host_word_q;
  reg [DW-1:0] host_wdata_q;

  wire host_pending = host_start | host_wait_q;
  wire req_write = host_wait_q ? host_write_q : host_write;
  wire req_bank = host_wait_q ? host_bank_q : host_bank;
  wire [RECORD_BITS-1:0] req_record = host_wait_q ? host_record_q : host_record;

  always @(posedge clk) begin
    if (host_start) begin
      host_write_q  <= host_write;
      host_bank_q   <= host_bank;
      host_record_q <= host_record;
      host_word_q   <= host_word;
      host_wdata_q  <= host_wdata & WORD_MASKS[host_word*DW+:DW];
    end
  end

  // ---------------------------------------------------------------------------
  // Read port arbitration
  // ---------------------------------------------------------------------------
  // The fetch goes first, but a host access that has waited one clock takes
  // the port, so the host never waits longer. The clock after a host write
  // grant is the write itself, and the fetch keeps off that bank to avoid a
  // read of the record being written.
  reg host_data_q;
  reg host_data_write_q;
  reg host_data_bank_q;

  wire write_busy = host_data_q & host_data_write_q;
  wire fetch_clash = fetch_req && (fetch_bank == req_bank);
  wire host_grant = host_pending & (host_wait_q | ~fetch_clash);
  wire fetch_block = (host_grant && (req_bank == fetch_bank)) ||
      (write_busy && (host_data_bank_q == fetch_bank));

  assign fetch_grant = fetch_req & ~fetch_block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_wait_q       <= 1'b0;
      host_data_q       <= 1'b0;
      host_data_write_q <= 1'b0;
      host_data_bank_q  <= 1'b0;
    end else begin
      host_wait_q       <= host_pending & ~host_grant;
      host_data_q       <= host_grant;
      host_data_write_q <= req_write;
      host_data_bank_q  <= req_bank;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  wire [1:0] rd_en;
  wire [2*RECORD_BITS-1:0] rd_addr;
  wire [1:0] wr_en;
  wire [2*RW-1:0] rd_data;
  reg fetch_data_bank_q;
  reg [RW-1:0] merged;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire host_here = host_grant && (req_bank == bank);
      wire fetch_here = fetch_grant && (fetch_bank == bank);

      assign rd_en[bank] = host_here | fetch_here;
      assign rd_addr[bank*RECORD_BITS+:RECORD_BITS] = host_here ? req_record : fetch_record;
      assign wr_en[bank] = write_busy && (host_data_bank_q == bank);

      hce_ram_1r1w #(
          .DEPTH(BANK_RECORDS),
          .WIDTH(RW)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en[bank]),
          .wr_addr(host_record_q),
          .wr_data(merged),
          .rd_en  (rd_en[bank]),
          .rd_addr(rd_addr[bank*RECORD_BITS+:RECORD_BITS]),
          .rd_data(rd_data[bank*RW+:RW])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (fetch_grant) begin
      fetch_data_bank_q <= fetch_bank;
    end
  end

  assign fetch_data = rd_data[fetch_data_bank_q*RW+:RW];

  // ---------------------------------------------------------------------------
  // Host word and write merge
  // ---------------------------------------------------------------------------
  // The write takes the whole record just read and replaces one word. The
  // host owns the bank it writes, so no fetch can change the record between
  // the read and the write.
  wire [RW-1:0] host_record_data = rd_data[host_data_bank_q*RW+:RW];

  integer word_index;
  always @(*) begin
    merged = host_record_data;
    for (word_index = 0; word_index < HCE_REC_WORDS; word_index = word_index + 1) begin
      if (host_word_q == word_index[3:0]) begin
        merged[word_index*DW+:DW] = host_wdata_q;
      end
    end
  end

  assign host_done  = host_data_q;
  assign host_rdata = host_record_data[host_word_q*DW+:DW];

  // ---------------------------------------------------------------------------
  // LAST_GROUP shadow
  // ---------------------------------------------------------------------------
  reg [2*BANK_RECORDS-1:0] shadow_q;

  wire control_write = write_busy && (host_word_q == HCE_W_CONTROL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= {(2 * BANK_RECORDS) {1'b0}};
    end else if (control_write) begin
      shadow_q[{host_data_bank_q, host_record_q}] <= host_wdata_q[HCE_C_LAST_GROUP];
    end
  end

  assign shadow_last   = shadow_q;
  assign shadow_change = {control_write & host_data_bank_q, control_write & ~host_data_bank_q};

endmodule
