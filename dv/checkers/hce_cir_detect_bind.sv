// ============================================================================
// hce_cir_detect_bind.sv  Binds the CIR detector checker
// ============================================================================

bind hce_cir_detect hce_cir_detect_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .det_start        (det_start),
    .flush            (flush),
    .run_words        (run_words),
    .run_w            (run_w),
    .det_rd_en        (det_rd_en),
    .det_rd_addr      (det_rd_addr),
    .det_scale        (det_scale),
    .det_peak_index   (det_peak_index),
    .det_peak_power   (det_peak_power),
    .det_noise        (det_noise),
    .det_thresh       (det_thresh),
    .det_not_found    (det_not_found),
    .det_edge_at_start(det_edge_at_start),
    .det_edge_index   (det_edge_index),
    .det_edge_power   (det_edge_power),
    .det_before_power (det_before_power)
);
