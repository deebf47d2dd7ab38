// ============================================================================
// hce_cir_mem_checker.sv  Assertions on the CIR memory ports
// ============================================================================

module hce_cir_mem_checker (
    clk,
    wr_en,
    wr_addr,
    det_rd_en,
    host_rd_en,
    ram_rd_addr
);

  `include "hce_cir_params.vh"

  input logic clk;
  input logic wr_en;
  input logic [HCE_CIR_WORD_BITS-1:0] wr_addr;
  input logic det_rd_en;
  input logic host_rd_en;
  input logic [HCE_CIR_WORD_BITS-1:0] ram_rd_addr;

  // The memory holds no control state, so the checks start once the read
  // enables are known.
  a_one_reader :
  assert property (@(posedge clk) disable iff ($isunknown(
      {det_rd_en, host_rd_en}
  )) !(det_rd_en && host_rd_en))
  else $error("detector and host read the CIR memory in one clock");

  a_no_read_during_write :
  assert property (@(posedge clk) disable iff ($isunknown(
      {det_rd_en, host_rd_en, wr_en}
  )) !((det_rd_en || host_rd_en) && wr_en && (ram_rd_addr == wr_addr)))
  else $error("CIR word %0d read and written in one clock", wr_addr);

endmodule
