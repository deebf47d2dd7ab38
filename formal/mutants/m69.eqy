# ============================================================================
# m69.eqy  Equivalence of mutant M69 with the original host side
# ============================================================================
# The mutant resets trigger_request_s2 to 1. The request lives until the
# first edge after reset, while owned_q is still 0, so arm_cmd stays low, and
# the host write flags it raises one clock later meet an empty write
# pipeline in the register unit (wp_valid_q is 0), so no status bit, write
# response or read value changes.
#
# Both sides are cut to the registers whose next state depends on
# trigger_request_s2 or the host write flags within one clock, with arm_cmd
# kept as a compared net, and every other register becomes an input shared
# by both sides, because the rest of the host side is the same text on both.
# The request and the flags are left unmatched, and the partitions that read
# owned_q or wp_valid_q are amended with their reset logic. The sby strategy
# is used because the sat strategy does not see a difference in reset values.

[gold]
read_verilog -lib ../../rtl/models/fakeregfile_128x64.v
read_verilog -sv -I ../../rtl/include ../../rtl/hce_sync.v ../../rtl/hce_regs_timebase.v ../../rtl/hce_regs_axi.v ../../rtl/hce_regs_file.v ../../rtl/hce_regs.v ../../rtl/hce_ram_1r1w.v ../../rtl/hce_seq_ram.v ../../rtl/hce_seq_stage.v ../../rtl/hce_seq_fetch.v ../../rtl/hce_seq_play.v ../../rtl/hce_seq_host.v ../../rtl/hce_seq.v ../../rtl/hce_host.v
prep -top hce_host
memory_map
flatten
opt_clean
select -set state t:$adff t:$dff
select -set seed w:u_seq.u_host.trigger_request_s2 w:u_seq.u_host.host_wr_err w:u_seq.u_host.host_wr_busy w:u_seq.u_host.host_wr_prog_err
select -set reach @seed %co*:-$adff,$dff:u_seq.u_host.arm_cmd:u_seq.arm_cmd:u_seq.u_play.arm_cmd
select -set observed @reach %co1 @state %i @seed %ci1 @state %i %u
select -set helpers w:u_seq.u_play.owned_q w:u_regs.u_file.wp_valid_q %ci1 @state %i
select -set roots @observed @helpers %u
select -set shown @roots %co1:+[Q] w:* %i w:u_seq.u_host.arm_cmd %u @seed %d
select -set kept @roots %ci1 w:u_seq.u_host.arm_cmd %u %ci*:-$adff,$dff @roots %u @shown %u
select -set cut @kept w:* %i @state @roots %d %co1:+[Q] w:* %i %i @shown %d
delete @kept %n
expose -input @cut
expose @shown
opt_clean
select -set state t:$adff t:$dff
rename -hide w:* @state %co:+[Q] @state %d x:* %u %d

[gate]
read_verilog -lib ../../rtl/models/fakeregfile_128x64.v
read_verilog -sv -I ../../rtl/include ../../rtl/hce_sync.v ../../rtl/hce_regs_timebase.v ../../rtl/hce_regs_axi.v ../../rtl/hce_regs_file.v ../../rtl/hce_regs.v ../../rtl/hce_ram_1r1w.v ../../rtl/hce_seq_ram.v ../../rtl/hce_seq_stage.v ../../rtl/hce_seq_fetch.v ../../rtl/hce_seq_play.v ../../build/mutants/M69/rtl/hce_seq_host.v ../../rtl/hce_seq.v ../../rtl/hce_host.v
prep -top hce_host
memory_map
flatten
opt_clean
select -set state t:$adff t:$dff
select -set seed w:u_seq.u_host.trigger_request_s2 w:u_seq.u_host.host_wr_err w:u_seq.u_host.host_wr_busy w:u_seq.u_host.host_wr_prog_err
select -set reach @seed %co*:-$adff,$dff:u_seq.u_host.arm_cmd:u_seq.arm_cmd:u_seq.u_play.arm_cmd
select -set observed @reach %co1 @state %i @seed %ci1 @state %i %u
select -set helpers w:u_seq.u_play.owned_q w:u_regs.u_file.wp_valid_q %ci1 @state %i
select -set roots @observed @helpers %u
select -set shown @roots %co1:+[Q] w:* %i w:u_seq.u_host.arm_cmd %u @seed %d
select -set kept @roots %ci1 w:u_seq.u_host.arm_cmd %u %ci*:-$adff,$dff @roots %u @shown %u
select -set cut @kept w:* %i @state @roots %d %co1:+[Q] w:* %i %i @shown %d
delete @kept %n
expose -input @cut
expose @shown
opt_clean
select -set state t:$adff t:$dff
rename -hide w:* @state %co:+[Q] @state %d x:* %u %d

[match *]
gold-nomatch u_seq.u_host.trigger_request_s2
gold-nomatch u_seq.u_host.host_wr_err
gold-nomatch u_seq.u_host.host_wr_busy
gold-nomatch u_seq.u_host.host_wr_prog_err

[collect *]
join *

[partition *]
amend u_seq.*owned*
amend u_regs.u_file.wp_valid_q

[strategy sby]
use sby
depth 5
