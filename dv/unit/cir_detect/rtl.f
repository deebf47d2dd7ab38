// ============================================================================
// rtl.f  Synthesizable sources of the CIR detector and stamp
// ============================================================================
+incdir+rtl/include
rtl/hce_csa.v
rtl/hce_cir_detect_power.v
rtl/hce_cir_detect_product.v
rtl/hce_cir_detect.v
rtl/hce_cir_stamp.v
