// ============================================================================
// files.f  Sources of the CIR detector and stamp unit testbench
// ============================================================================
+incdir+rtl/include
rtl/hce_csa.v
rtl/hce_cir_detect_power.v
rtl/hce_cir_detect_product.v
rtl/hce_cir_detect.v
rtl/hce_cir_stamp.v
dv/checkers/hce_cir_detect_checker.sv
dv/checkers/hce_cir_stamp_checker.sv
dv/checkers/hce_cir_detect_bind.sv
dv/checkers/hce_cir_stamp_bind.sv
dv/unit/cir_detect/tb_cir_detect.sv
