+incdir+rtl/include
rtl/hce_reset_sync.v
rtl/hce_sync.v
rtl/hce_regs_timebase.v
rtl/hce_regs_axi.v
rtl/hce_ram_1r1w.v
rtl/hce_csa.v
rtl/hce_cir_regs.v
rtl/hce_cir_ctrl.v
rtl/hce_cir_accum.v
rtl/hce_cir_corr_seq.v
rtl/hce_cir_corr_chain.v
rtl/hce_cir_corr.v
rtl/hce_cir_mem.v
rtl/hce_cir_detect_power.v
rtl/hce_cir_detect_product.v
rtl/hce_cir_detect.v
rtl/hce_cir_stamp.v
rtl/hce_cir_top.v
