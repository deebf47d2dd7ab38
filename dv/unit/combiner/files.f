+incdir+rtl/include
rtl/hce_csa.v
rtl/hce_comb_cmul.v
rtl/hce_comb_tree.v
rtl/hce_comb_scale.v
rtl/hce_comb_sat_count.v
rtl/hce_combiner.v
dv/checkers/hce_combiner_checker.sv
dv/checkers/hce_combiner_bind.sv
dv/unit/combiner/tb_combiner.sv
