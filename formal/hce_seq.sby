[tasks]
local
fetch bitlevel
time bitlevel
group bitlevel
fields bitlevel
host bitlevel
bmc bitlevel
cover

[options]
local: mode prove
local: depth 20
fetch: mode prove
time: mode prove
group: mode prove
fields: mode prove
host: mode prove
host: depth 20
bmc: mode bmc
bmc: depth 80
cover: mode cover
cover: depth 56
cover: vcd off

[engines]
local: smtbmc bitwuzla
fetch: abc pdr
time: abc pdr
group: abc pdr
fields: abc pdr
host: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
local: read_slang -I include -D HCE_PART_APPLY -D HCE_PART_SLOT -D HCE_PART_ORDER -D HCE_PART_STABLE -D HCE_ASSUME_TIME -D HCE_ASSUME_HOLD hce_ram_1r1w.v hce_seq_ram.v hce_seq_stage.v hce_seq_fetch.v hce_seq_play.v hce_seq_host.v hce_seq.v hce_seq_formal.sv --top hce_seq_formal
fetch: read_slang -I include -D HCE_PART_FETCH -D HCE_ASSUME_FETCH_BANK hce_ram_1r1w.v hce_seq_ram.v hce_seq_stage.v hce_seq_fetch.v hce_seq_play.v hce_seq_host.v hce_seq.v hce_seq_formal.sv --top hce_seq_formal
time: read_slang -I include -D HCE_PART_FETCH -D HCE_PART_TIME hce_ram_1r1w.v hce_seq_ram.v hce_seq_stage.v hce_seq_fetch.v hce_seq_play.v hce_seq_host.v hce_seq.v hce_seq_formal.sv --top hce_seq_formal
group: read_slang -I include -D HCE_PART_GROUP hce_ram_1r1w.v hce_seq_ram.v hce_seq_stage.v hce_seq_fetch.v hce_seq_play.v hce_seq_host.v hce_seq.v hce_seq_formal.sv --top hce_seq_formal
fields: read_slang -I include -D HCE_PART_FIELDS hce_ram_1r1w.v hce_seq_ram.v hce_seq_stage.v hce_seq_fetch.v hce_seq_play.v hce_seq_host.v hce_seq.v hce_seq_formal.sv --top hce_seq_formal
host: read_slang -I include -D HCE_PART_HOST hce_ram_1r1w.v hce_seq_ram.v hce_seq_stage.v hce_seq_fetch.v hce_seq_play.v hce_seq_host.v hce_seq.v hce_seq_formal.sv --top hce_seq_formal
bmc: read_slang -I include -D HCE_PART_APPLY -D HCE_PART_SLOT -D HCE_PART_ORDER -D HCE_PART_STABLE -D HCE_PART_FETCH -D HCE_PART_TIME -D HCE_PART_GROUP -D HCE_PART_FIELDS -D HCE_PART_HOST -D HCE_PART_DRAIN hce_ram_1r1w.v hce_seq_ram.v hce_seq_stage.v hce_seq_fetch.v hce_seq_play.v hce_seq_host.v hce_seq.v hce_seq_formal.sv --top hce_seq_formal
cover: read_slang -I include -D HCE_PART_COVER hce_ram_1r1w.v hce_seq_ram.v hce_seq_stage.v hce_seq_fetch.v hce_seq_play.v hce_seq_host.v hce_seq.v hce_seq_formal.sv --top hce_seq_formal
prep -top hce_seq_formal
flatten
bitlevel: memory_map -formal
bitlevel: opt -fast
bitlevel: techmap
bitlevel: opt -fast
bitlevel: setundef -anyseq

[files]
../rtl/hce_ram_1r1w.v
../rtl/hce_seq_ram.v
../rtl/hce_seq_stage.v
../rtl/hce_seq_fetch.v
../rtl/hce_seq_play.v
../rtl/hce_seq_host.v
../rtl/hce_seq.v
hce_seq_formal.sv
include/hce_params.vh ../rtl/include/hce_params.vh
include/hce_regmap.vh ../rtl/include/hce_regmap.vh
include/hce_record.vh ../rtl/include/hce_record.vh
include/hce_time_chunk.vh ../rtl/include/hce_time_chunk.vh
