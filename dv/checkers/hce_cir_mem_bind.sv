// ============================================================================
// hce_cir_mem_bind.sv  Binds the CIR memory checker
// ============================================================================

bind hce_cir_mem hce_cir_mem_checker u_cir_mem_checker (
    .clk        (clk),
    .wr_en      (wr_en),
    .wr_addr    (wr_addr),
    .det_rd_en  (det_rd_en),
    .host_rd_en (host_rd_en),
    .ram_rd_addr(ram_rd_addr)
);
