// ============================================================================
// files.f  Sources of the delay memory unit testbench
// ============================================================================
+incdir+rtl/include
-f rtl/models/models.f
rtl/hce_reset_sync.v
rtl/hce_sync.v
rtl/hce_ram_1r1w.v
rtl/hce_delay_head.v
rtl/hce_delay_replica.v
rtl/hce_delay_mem.v
dv/checkers/hce_delay_mem_checker.sv
dv/checkers/hce_delay_mem_bind.sv
dv/unit/delay_mem/tb_delay_mem.sv
