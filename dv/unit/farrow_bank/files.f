// ============================================================================
// files.f  Sources of the Farrow bank unit testbench
// ============================================================================
-f dv/unit/farrow_bank/rtl.f
dv/checkers/hce_farrow_bank_checker.sv
dv/checkers/hce_farrow_bank_bind.sv
dv/unit/farrow_bank/tb_farrow_bank_model.c
dv/unit/farrow_bank/tb_farrow_bank.sv
