+incdir+rtl/include
rtl/hce_sync.v
rtl/hce_regs_timebase.v
rtl/hce_regs.v
rtl/hce_seq.v
dv/checkers/hce_regs_checker.sv
dv/checkers/hce_seq_checker.sv
dv/checkers/hce_regs_bind.sv
dv/checkers/hce_seq_bind.sv
dv/unit/regs/tb_regs_pkg.sv
dv/unit/regs/tb_regs.sv
