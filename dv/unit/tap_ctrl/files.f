// ============================================================================
// files.f  Sources of the tap controller unit testbench
// ============================================================================
+incdir+rtl/include
rtl/hce_csa.v
rtl/hce_tap_pipe.v
rtl/hce_tap_split_add.v
rtl/hce_tap_split_loop.v
rtl/hce_tap_trig.v
rtl/hce_tap_rotate.v
rtl/hce_tap_gain.v
rtl/hce_tap_nco.v
rtl/hce_tap_coef.v
rtl/hce_tap_window.v
rtl/hce_tap_steps.v
rtl/hce_tap_restart.v
rtl/hce_tap_carry_pick.v
rtl/hce_tap_loop_sums.v
rtl/hce_tap_lanes.v
rtl/hce_tap_accum.v
rtl/hce_tap_ctrl.v
dv/checkers/hce_tap_ctrl_checker.sv
dv/checkers/hce_tap_ctrl_bind.sv
dv/unit/tap_ctrl/tb_tap_ctrl_pkg.sv
dv/unit/tap_ctrl/tb_tap_ctrl.sv
