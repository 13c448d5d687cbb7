[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DCHANNEL_WAIT=1 -DREAD_TIME=2 -DSUSPEND_TIME=2 -DMIN_RUN=8 -DHOST_AHEAD=1 -DHOST_READ_BOUND=24 -I . --top iol_sched_die_formal iol_sched_die_formal.sv iol_sched_die.v
prep -top iol_sched_die_formal
flatten
techmap t:$shiftx t:$shift
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
iol_sched_die_formal.sv
../rtl/include/iol_defs.vh
../rtl/include/iol_nand.vh
../rtl/include/iol_regmap.vh
../rtl/sched/iol_sched_die.v
