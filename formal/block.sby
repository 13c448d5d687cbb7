[tasks]
bmc
trace
reach

[options]
bmc: mode bmc
bmc: depth 34
bmc: aigsmt none
trace: mode bmc
trace: depth 37
reach: mode bmc
reach: depth 38
reach: aigsmt none

[engines]
bmc: abc bmc3
trace: smtbmc yices
reach: abc bmc3

[script]
bmc: read_slang -DFORMAL -I . --top iol_block_formal iol_block_formal.sv iol_block.v iol_block_issue.v iol_block_pace.v iol_block_inputs.v iol_block_lists.v iol_block_pool.v iol_block_victim.v iol_block_wear.v iol_block_table.v iol_fifo.v iol_skid.v iol_ram_1r1w.v
trace: read_slang -DFORMAL -I . --top iol_block_formal iol_block_formal.sv iol_block.v iol_block_issue.v iol_block_pace.v iol_block_inputs.v iol_block_lists.v iol_block_pool.v iol_block_victim.v iol_block_wear.v iol_block_table.v iol_fifo.v iol_skid.v iol_ram_1r1w.v
reach: read_slang -DFORMAL -DREACH_CHECK -I . --top iol_block_formal iol_block_formal.sv iol_block.v iol_block_issue.v iol_block_pace.v iol_block_inputs.v iol_block_lists.v iol_block_pool.v iol_block_victim.v iol_block_wear.v iol_block_table.v iol_fifo.v iol_skid.v iol_ram_1r1w.v
prep -top iol_block_formal
bmc: flatten
bmc: memory_nordff
bmc: memory_map -formal
bmc: techmap
bmc: opt -fast
bmc: setundef -undriven -anyseq
bmc: setundef -anyseq
reach: flatten
reach: memory_nordff
reach: memory_map -formal
reach: techmap
reach: opt -fast
reach: setundef -undriven -anyseq
reach: setundef -anyseq

[files]
iol_block_formal.sv
../rtl/include/iol_defs.vh
../rtl/include/iol_nand.vh
../rtl/block/iol_block.v
../rtl/block/iol_block_issue.v
../rtl/block/iol_block_pace.v
../rtl/block/iol_block_inputs.v
../rtl/block/iol_block_lists.v
../rtl/block/iol_block_pool.v
../rtl/block/iol_block_victim.v
../rtl/block/iol_block_wear.v
../rtl/block/iol_block_table.v
../rtl/common/iol_fifo.v
../rtl/common/iol_skid.v
../rtl/common/iol_ram_1r1w.v
