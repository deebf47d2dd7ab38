# ============================================================================
# m40.eqy  Equivalence of mutant M40 with the original delay accumulator
# ============================================================================
# The mutant turns the offset clamp from > into >=, which differs only for an
# offset equal to the limit, where both arms give the limit. Only the Array
# build has the clamp, so both sides are elaborated with two outputs.

[gold]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_tap_dsum.v ../../rtl/hce_tap_accum.v
chparam -set OUTPUTS 2 hce_tap_accum
prep -top hce_tap_accum

[gate]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_tap_dsum.v ../../build/mutants/M40/rtl/hce_tap_accum.v
chparam -set OUTPUTS 2 hce_tap_accum
prep -top hce_tap_accum

[strategy sat]
use sat
depth 5
