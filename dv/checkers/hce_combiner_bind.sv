// ============================================================================
// hce_combiner_bind.sv  Binds the combiner checker
// ============================================================================

bind hce_combiner hce_combiner_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .regs_sat_clear(regs_sat_clear),
    .dac_i         (dac_i),
    .dac_q         (dac_q),
    .comb_sat_ev   (comb_sat_ev),
    .comb_sat_i    (comb_sat_i),
    .comb_sat_q    (comb_sat_q),
    .sat_count_i   (sat_count_i),
    .sat_count_q   (sat_count_q),
    .clip_i_s11    (clip_i_s11),
    .clip_q_s11    (clip_q_s11)
);
