// ============================================================================
// hce_cir_accum_bind.sv  Binds the accumulation memory checker
// ============================================================================

bind hce_cir_accum hce_cir_accum_checker u_cir_accum_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .acc_valid (acc_valid),
    .acc_first (acc_first),
    .acc_word  (acc_word),
    .flush     (flush),
    .corr_rd_en(corr_rd_en),
    .ram_rd_en (ram_rd_en),
    .valid_s1  (valid_s1),
    .valid_s2  (valid_s2),
    .wr_en_s3  (wr_en_s3),
    .wr_addr_s3(wr_addr_s3)
);
