// ============================================================================
// files_duplex.f  Sources of the duplex top-level testbench
// ============================================================================

-f rtl/hce_duplex.f
-f rtl/models/models.f
+incdir+rtl/include

dv/tb/hce_duplex_if.sv
dv/tb/hce_tb_pkg.sv
dv/tb/hce_tests_path.sv
dv/tb/hce_tests_noise.sv
dv/tb/hce_tests_play.sv
dv/tb/hce_tests_host.sv
dv/tb/hce_tests_hostpath.sv
dv/tb/hce_tests_arith.sv
dv/tb/tb_duplex.sv

dv/checkers/hce_delay_mem_checker.sv
dv/checkers/hce_delay_mem_bind.sv
dv/checkers/hce_tap_ctrl_checker.sv
dv/checkers/hce_tap_ctrl_bind.sv
dv/checkers/hce_farrow_bank_checker.sv
dv/checkers/hce_farrow_bank_bind.sv
dv/checkers/hce_combiner_checker.sv
dv/checkers/hce_combiner_bind.sv
dv/checkers/hce_noise_checker.sv
dv/checkers/hce_noise_bind.sv
dv/checkers/hce_regs_checker.sv
dv/checkers/hce_regs_bind.sv
dv/checkers/hce_seq_checker.sv
dv/checkers/hce_seq_bind.sv
dv/checkers/hce_axi_checker.sv
dv/checkers/hce_dac_checker.sv
dv/checkers/hce_top_bind.sv

dv/model/hce_model.c
dv/model/hce_model_event.c
dv/model/hce_model_tap.c
dv/model/hce_model_seq.c
dv/model/hce_model_dsp.c
dv/model/hce_model_noise.c
