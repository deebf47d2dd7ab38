// ============================================================================
// hce_regs_bind.sv  Binds the register checkers into hce_regs
// ============================================================================

bind hce_regs hce_regs_checker u_hce_regs_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axi_awaddr (s_axi_awaddr),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wdata  (s_axi_wdata),
    .s_axi_wstrb  (s_axi_wstrb),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_araddr (s_axi_araddr),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rdata  (s_axi_rdata),
    .s_axi_rresp  (s_axi_rresp),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .irq          (irq),
    .regs_count   (regs_count),
    .wr_valid_s0  (wr_valid_s0),
    .rd_valid_s0  (rd_valid_s0),
    .rd_addr_s0   (rd_addr_s0),
    .b_push       (b_push),
    .r_push       (r_push),
    .host_wr_valid(host_wr_valid),
    .host_wr_addr (host_wr_addr),
    .host_rd_valid(host_rd_valid),
    .host_rd_addr (host_rd_addr),
    .host_count   (host_count),
    .host_ram_done(host_ram_done)
);

bind hce_regs_file hce_regs_file_checker u_hce_regs_file_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .irq       (irq),
    .status    (status_q),
    .irq_en    (irq_en_q),
    .clear     (clear_s3),
    .clear_next(clear_s2),
    .flags     (write_flags_s3),
    .event_set (event_set)
);
