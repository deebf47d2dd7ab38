# ============================================================================
# m64.eqy  Equivalence of mutant M64 with the original Farrow subfilter
# ============================================================================
# The mutant turns digit < 0 into digit <= 0 in the constant function
# term_code, inside a branch taken only for a nonzero digit, so both sides
# elaborate to the same term codes. Only the ports, the term vectors, each
# level of the carry-save trees and the stage 3 and 4 registers are matched,
# because matching every net of the trees makes the partition step run for
# hours.

[gold]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_csa.v ../../rtl/hce_farrow_subfilter.v
prep -top hce_farrow_subfilter
flatten

[gate]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_csa.v ../../build/mutants/M64/rtl/hce_farrow_subfilter.v
prep -top hce_farrow_subfilter
flatten

[match *]
nodefault
gold-match sum_s2
gold-match diff_s2
gold-match b_s4
gold-match *.terms
gold-match *.reduced
gold-match *.sum_s3
gold-match *.carry_s3

[collect *]
join *.terms
join *.reduced
join *.sum_s3
join *.carry_s3
join b_s4

[strategy sat]
use sat
depth 2
