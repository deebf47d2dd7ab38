+incdir+rtl/include
rtl/hce_farrow_delay.v
rtl/hce_farrow_window.v
rtl/hce_farrow_subfilter.v
rtl/hce_farrow_horner.v
rtl/hce_farrow_lane.v
rtl/hce_farrow_bank.v
dv/checkers/hce_farrow_bank_checker.sv
dv/checkers/hce_farrow_bank_bind.sv
dv/unit/farrow_bank/tb_farrow_bank_model.c
dv/unit/farrow_bank/tb_farrow_bank.sv
