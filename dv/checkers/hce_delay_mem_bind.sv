// ============================================================================
// hce_delay_mem_bind.sv  Binds the delay memory checker to each replica
// ============================================================================

bind hce_delay_replica hce_delay_mem_checker u_delay_mem_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_row        (req_row),
    .head_wr_bank_en(head_wr_bank_en),
    .head_wr_addr   (head_wr_addr),
    .rd_en_s2       (rd_en_s2),
    .rd_addr_s2     (rd_addr_s2),
    .head_sel_s2    (head_sel_s2),
    .stage_sel_s2   (stage_sel_s2),
    .block          (block),
    .block_prev     (block_prev)
);
