# ============================================================================
# m92.eqy  Equivalence of mutant M92 with the original correlator
# ============================================================================
# The mutant adds a ninth chain, whose input and output selects lie past the
# ends of the read word and the CIR word. The simulator reads x for such an
# input select and drops the bits written to such an output select. The
# Verilog frontend ties that output to constants instead, which the hierarchy
# pass refuses, so the gate's ninth output is given a net of its own that
# drives nothing, as in the simulator. Only ports and register outputs keep
# their names as match points. Most partitions pass the SAT check at
# once, and the carry registers of the chains, which time it out, go to PDR.

[gold]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_cir_corr_seq.v ../../rtl/hce_cir_corr_chain.v ../../rtl/hce_cir_corr.v
prep -top hce_cir_corr
flatten
opt_clean
select -set state t:$adff t:$dff
rename -hide w:* @state %co:+[Q] @state %d x:* %u %d

[gate]
read_verilog -sv -I ../../rtl/include ../../rtl/hce_cir_corr_seq.v ../../rtl/hce_cir_corr_chain.v ../../build/mutants/M92/rtl/hce_cir_corr.v
cd hce_cir_corr
proc
add -wire dropped_h 32
connect -port gen_part[8].u_chain h dropped_h
cd ..
prep -top hce_cir_corr
flatten
opt_clean
select -set state t:$adff t:$dff
rename -hide w:* @state %co:+[Q] @state %d x:* %u %d

[strategy sat]
use sat
depth 1
timeout 20

[strategy pdr]
use sby
engine abc pdr
