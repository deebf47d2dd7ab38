// ============================================================================
// hce_array.f  Sources of the Array build
// ============================================================================
+incdir+rtl/include
rtl/hce_reset_sync.v
rtl/hce_sync.v
rtl/hce_regs_timebase.v
rtl/hce_regs_axi.v
rtl/hce_regs_file.v
rtl/hce_regs.v
rtl/hce_seq_ram.v
rtl/hce_seq_stage.v
rtl/hce_seq_fetch.v
rtl/hce_seq_play.v
rtl/hce_seq_host.v
rtl/hce_seq.v
rtl/hce_host.v
rtl/hce_tap_pipe.v
rtl/hce_tap_split_add.v
rtl/hce_tap_split_loop.v
rtl/hce_tap_steps.v
rtl/hce_tap_restart.v
rtl/hce_tap_carry_pick.v
rtl/hce_tap_loop_sums.v
rtl/hce_tap_lanes.v
rtl/hce_tap_accum.v
rtl/hce_tap_nco.v
rtl/hce_tap_gain.v
rtl/hce_tap_trig.v
rtl/hce_tap_rotate.v
rtl/hce_tap_coef.v
rtl/hce_tap_window.v
rtl/hce_tap_ctrl.v
rtl/hce_ram_1r1w.v
rtl/hce_delay_head.v
rtl/hce_delay_replica.v
rtl/hce_delay_mem.v
rtl/hce_farrow_delay.v
rtl/hce_farrow_window.v
rtl/hce_farrow_subfilter.v
rtl/hce_farrow_horner.v
rtl/hce_farrow_lane.v
rtl/hce_farrow_bank.v
rtl/hce_comb_cmul.v
rtl/hce_comb_tree.v
rtl/hce_comb_scale.v
rtl/hce_comb_sat_count.v
rtl/hce_combiner.v
rtl/hce_csa.v
rtl/hce_noise_lcg_step.v
rtl/hce_noise_mrg_step.v
rtl/hce_noise_restart.v
rtl/hce_noise_product.v
rtl/hce_noise_gauss.v
rtl/hce_noise_scale.v
rtl/hce_noise.v
rtl/hce_array_top.v
