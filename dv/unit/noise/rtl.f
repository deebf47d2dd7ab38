// ============================================================================
// rtl.f  Synthesizable sources of the noise source
// ============================================================================
+incdir+rtl/include
rtl/hce_csa.v
rtl/hce_noise_lcg_step.v
rtl/hce_noise_mrg_step.v
rtl/hce_noise_restart.v
rtl/hce_noise_product.v
rtl/hce_noise_gauss.v
rtl/hce_noise_scale.v
rtl/hce_noise.v
