// ============================================================================
// files_duplex_gates.f  Testbench of the duplex netlist, without the RTL
// ============================================================================

// The netlist and the cell models are named by the make target. Only the
// checkers of the top ports are bound, because the unit checkers read nets
// that synthesis renames.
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

dv/checkers/hce_axi_checker.sv
dv/checkers/hce_dac_checker.sv
dv/checkers/hce_top_bind.sv

dv/model/hce_model.c
dv/model/hce_model_event.c
dv/model/hce_model_tap.c
dv/model/hce_model_seq.c
dv/model/hce_model_dsp.c
dv/model/hce_model_noise.c
