// ============================================================================
// hce_cir_mem.v  CIR memory, one write and one read port
// ============================================================================

module hce_cir_mem (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    det_rd_en,
    det_rd_addr,
    host_rd_en,
    host_rd_addr,
    rd_data
);

  `include "hce_cir_params.vh"

  input wire clk;
  input wire wr_en;
  input wire [HCE_CIR_WORD_BITS-1:0] wr_addr;
  input wire [HCE_CIR_H_WORD_WIDTH-1:0] wr_data;
  input wire det_rd_en;
  input wire [HCE_CIR_WORD_BITS-1:0] det_rd_addr;
  input wire host_rd_en;
  input wire [HCE_CIR_WORD_BITS-1:0] host_rd_addr;
  output wire [HCE_CIR_H_WORD_WIDTH-1:0] rd_data;

  // --------------------------------------------------------------------------
  // Read port owner
  // --------------------------------------------------------------------------
  // Host reads are served only while the block is idle or done, so the two
  // never meet and the select needs no arbitration.
  wire                            ram_rd_en = det_rd_en || host_rd_en;
  wire [   HCE_CIR_WORD_BITS-1:0] ram_rd_addr = host_rd_en ? host_rd_addr : det_rd_addr;

  // --------------------------------------------------------------------------
  // Memory and read register
  // --------------------------------------------------------------------------
  wire [HCE_CIR_H_WORD_WIDTH-1:0] ram_rd_data;
  reg  [HCE_CIR_H_WORD_WIDTH-1:0] rd_data_q;

  hce_ram_1r1w #(
      .DEPTH(HCE_CIR_WORDS),
      .WIDTH(HCE_CIR_H_WORD_WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  always @(posedge clk) begin
    rd_data_q <= ram_rd_data;
  end

  assign rd_data = rd_data_q;

endmodule
