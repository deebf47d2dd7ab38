// ============================================================================
// files.f  Sources of the correlator unit testbench
// ============================================================================
+incdir+rtl/include
-f rtl/models/models.f
rtl/hce_ram_1r1w.v
rtl/hce_cir_accum.v
rtl/hce_cir_corr_seq.v
rtl/hce_cir_corr_chain.v
rtl/hce_cir_corr.v
rtl/hce_cir_mem.v
dv/checkers/hce_cir_accum_checker.sv
dv/checkers/hce_cir_accum_bind.sv
dv/checkers/hce_cir_corr_checker.sv
dv/checkers/hce_cir_corr_bind.sv
dv/checkers/hce_cir_mem_checker.sv
dv/checkers/hce_cir_mem_bind.sv
dv/unit/cir_corr/tb_cir_corr.sv
