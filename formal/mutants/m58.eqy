# ============================================================================
# m58.eqy  Equivalence of mutant M58 with the original delay accumulator
# ============================================================================
# The mutant flips the constant in the lint sink of the unused top bits of
# the step sums. The sink drives nothing, so no output can change.

[gold]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_tap_dsum.v ../../rtl/hce_tap_split_add.v ../../rtl/hce_tap_accum.v
prep -top hce_tap_accum

[gate]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_tap_dsum.v ../../rtl/hce_tap_split_add.v ../../build/mutants/M58/rtl/hce_tap_accum.v
prep -top hce_tap_accum

[strategy sat]
use sat
depth 5
