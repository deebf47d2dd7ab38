// ============================================================================
// files_cir.f  Sources of the CIR accumulator top-level testbench
// ============================================================================

-f rtl/hce_cir.f
-f rtl/models/models.f
+incdir+rtl/include

dv/tb/hce_cir_if.sv
dv/tb/hce_cir_tb_pkg.sv
dv/tb/hce_cir_tests.sv
dv/tb/hce_cir_tests_host.sv
dv/tb/tb_cir.sv

dv/checkers/hce_cir_ctrl_checker.sv
dv/checkers/hce_cir_ctrl_bind.sv
dv/checkers/hce_cir_accum_checker.sv
dv/checkers/hce_cir_accum_bind.sv
dv/checkers/hce_cir_corr_checker.sv
dv/checkers/hce_cir_corr_bind.sv
dv/checkers/hce_cir_mem_checker.sv
dv/checkers/hce_cir_mem_bind.sv
dv/checkers/hce_cir_detect_checker.sv
dv/checkers/hce_cir_detect_bind.sv
dv/checkers/hce_cir_stamp_checker.sv
dv/checkers/hce_cir_stamp_bind.sv
dv/checkers/hce_axi_checker.sv
dv/checkers/hce_cir_top_bind.sv

dv/model/hce_cir_model.c
dv/model/hce_cir_model_dsp.c
