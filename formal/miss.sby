[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -I . --top iol_miss_replay_formal iol_miss_replay_formal.sv iol_miss_replay.v
prep -top iol_miss_replay_formal
flatten
techmap t:$shiftx t:$shift
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
iol_miss_replay_formal.sv
../rtl/include/iol_defs.vh
../rtl/miss/iol_miss_replay.v
