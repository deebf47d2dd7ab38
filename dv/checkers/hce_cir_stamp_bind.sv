// ============================================================================
// hce_cir_stamp_bind.sv  Binds the CIR stamp checker
// ============================================================================

bind hce_cir_stamp hce_cir_stamp_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .stamp_start      (stamp_start),
    .flush            (flush),
    .det_not_found    (det_not_found),
    .det_edge_at_start(det_edge_at_start),
    .det_edge_index   (det_edge_index),
    .det_edge_power   (det_edge_power),
    .det_before_power (det_before_power),
    .det_thresh       (det_thresh),
    .dividing         (dividing),
    .stamp_frac       (stamp_frac),
    .stamp_ts         (stamp_ts)
);
