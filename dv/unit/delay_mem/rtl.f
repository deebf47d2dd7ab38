// ============================================================================
// rtl.f  Synthesizable sources of the delay memory
// ============================================================================
+incdir+rtl/include
rtl/hce_ram_1r1w.v
rtl/hce_delay_head.v
rtl/hce_delay_replica.v
rtl/hce_delay_mem.v
