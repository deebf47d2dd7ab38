// ============================================================================
// hce_cir_corr_bind.sv  Binds the correlator checker
// ============================================================================

bind hce_cir_corr hce_cir_corr_checker u_cir_corr_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .corr_start  (corr_start),
    .flush       (flush),
    .run_k       (run_k),
    .run_s       (run_s),
    .corr_rd_en  (corr_rd_en),
    .corr_rd_addr(corr_rd_addr),
    .cir_wr_en   (cir_wr_en),
    .cir_wr_addr (cir_wr_addr),
    .cir_or      (cir_or)
);
