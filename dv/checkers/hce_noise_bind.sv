// ============================================================================
// hce_noise_bind.sv  Binds the noise source checker
// ============================================================================

bind hce_noise hce_noise_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_noise_level (regs_noise_level),
    .regs_noise_reseed(regs_noise_reseed),
    .noise_i          (noise_i),
    .noise_q          (noise_q),
    .lcg_load         (lcg_load),
    .mrg_load         (mrg_load),
    .seq_valid        (seq_valid),
    .mrg_value        (mrg_value)
);
