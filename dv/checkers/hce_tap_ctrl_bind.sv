// ============================================================================
// hce_tap_ctrl_bind.sv  Binds the tap controller checker
// ============================================================================

bind hce_tap_ctrl hce_tap_ctrl_checker #(
    .OUTPUTS(OUTPUTS),
    .WINDOW (FARROW_TAPS)
) u_tap_ctrl_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_pend_fields(seq_pend_fields),
    .seq_pend_mask  (seq_pend_mask),
    .seq_pend_valid (seq_pend_valid),
    .seq_apply      (seq_apply),
    .seq_apply_lane (seq_apply_lane),
    .tc_row         (tc_row),
    .tc_sel         (tc_sel),
    .tc_offset      (tc_offset),
    .tc_mu          (tc_mu),
    .tc_coef        (tc_coef),
    .tc_clamp_ev    (tc_clamp_ev),
    .tc_n_s5        (tc_n_s5),
    .tc_lead_s5     (tc_lead_s5)
);
