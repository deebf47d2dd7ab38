// ============================================================================
// hce_farrow_bank_bind.sv  Binds the Farrow bank checker
// ============================================================================

bind hce_farrow_bank hce_farrow_bank_checker #(
    .INPUTS(INPUTS)
) u_farrow_bank_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .mem_block     (mem_block),
    .mem_block_prev(mem_block_prev),
    .tc_sel        (tc_sel),
    .tc_offset     (tc_offset),
    .tc_mu         (tc_mu),
    .fb_y          (fb_y)
);
