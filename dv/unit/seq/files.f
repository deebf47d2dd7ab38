// ============================================================================
// files.f  Sources of the sequencer unit testbench
// ============================================================================
+incdir+rtl/include
-f rtl/models/models.f
rtl/hce_sync.v
rtl/hce_regs_timebase.v
rtl/hce_regs_axi.v
rtl/hce_regs_file.v
rtl/hce_regs.v
rtl/hce_ram_1r1w.v
rtl/hce_seq_ram.v
rtl/hce_seq_stage.v
rtl/hce_seq_fetch.v
rtl/hce_seq_play.v
rtl/hce_seq_host.v
rtl/hce_seq.v
dv/checkers/hce_regs_checker.sv
dv/checkers/hce_seq_checker.sv
dv/checkers/hce_regs_bind.sv
dv/checkers/hce_seq_bind.sv
dv/unit/regs/tb_regs_pkg.sv
dv/unit/seq/tb_seq_pkg.sv
dv/unit/seq/tb_seq.sv
