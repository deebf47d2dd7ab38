# ============================================================================
# m59.eqy  Equivalence of mutant M59 with the original Farrow subfilter
# ============================================================================
# The mutant swaps the two product groups of every order, so each stage 3
# register holds the other group's partial sum. Stage 4 adds both groups, so
# the group registers are left unmatched and the sum at stage 4 is compared.

[gold]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_farrow_subfilter.v
prep -top hce_farrow_subfilter

[gate]
read_verilog -sv -I ../../rtl/include ../../build/mutants/M59/rtl/hce_farrow_subfilter.v
prep -top hce_farrow_subfilter

[match hce_farrow_subfilter]
gold-nomatch *partial*
gold-nomatch *group_s3*
gate-nomatch *partial*
gate-nomatch *group_s3*

[strategy sat]
use sat
depth 5
