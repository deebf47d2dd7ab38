# ============================================================================
# m40.eqy  Equivalence of mutant M40 with the original delay accumulator
# ============================================================================
# The mutant turns the offset clamp from > into >=, which differs only for an
# offset equal to the limit, where both arms give the limit. Only the Array
# build has the clamp, so both sides are elaborated with two outputs. The
# mutated line feeds only offset_load_q, and the rest of the module is the
# same text on both sides, so both are cut to the input cone of that register.

[gold]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_tap_split_add.v ../../rtl/hce_tap_steps.v ../../rtl/hce_tap_restart.v ../../rtl/hce_tap_carry_pick.v ../../rtl/hce_tap_loop_sums.v ../../rtl/hce_tap_lanes.v ../../rtl/hce_tap_accum.v
chparam -set OUTPUTS 2 hce_tap_accum
prep -top hce_tap_accum
flatten
cd hce_tap_accum
select -set cone w:offset_load_q %ci*
delete @cone %n
cd ..
expose w:offset_load_q
opt_clean

[gate]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_tap_split_add.v ../../rtl/hce_tap_steps.v ../../rtl/hce_tap_restart.v ../../rtl/hce_tap_carry_pick.v ../../rtl/hce_tap_loop_sums.v ../../rtl/hce_tap_lanes.v ../../build/mutants/M40/rtl/hce_tap_accum.v
chparam -set OUTPUTS 2 hce_tap_accum
prep -top hce_tap_accum
flatten
cd hce_tap_accum
select -set cone w:offset_load_q %ci*
delete @cone %n
cd ..
expose w:offset_load_q
opt_clean

[strategy sat]
use sat
depth 5
