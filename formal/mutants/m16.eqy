# ============================================================================
# m16.eqy  Equivalence of mutant M16 with the original window unit
# ============================================================================
# The mutant turns the compare of a maximum from > into >=, which picks the
# other operand only when both are equal. The compare exists only in the
# Array build, so both sides are elaborated with two outputs.

[gold]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_tap_pipe.v ../../rtl/hce_tap_window.v
chparam -set OUTPUTS 2 hce_tap_window
prep -top hce_tap_window

[gate]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_tap_pipe.v ../../build/mutants/M16/rtl/hce_tap_window.v
chparam -set OUTPUTS 2 hce_tap_window
prep -top hce_tap_window

[strategy sat]
use sat
depth 5
