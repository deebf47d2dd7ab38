// ============================================================================
// files.f  Sources of the noise source unit testbench
// ============================================================================
-f dv/unit/noise/rtl.f
dv/checkers/hce_noise_checker.sv
dv/checkers/hce_noise_bind.sv
dv/unit/noise/tb_noise_model.c
dv/unit/noise/tb_noise.sv
