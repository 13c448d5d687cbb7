[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --libmap libraries.map -I GOLD/rtl/include GOLD/formal/mutants/M09.sv --top iol_map_dram_miter_cfg
prep -top iol_map_dram_miter
memory_map
opt -fast

[file libraries.map]
library gold GOLD/rtl/common/iol_fifo.v, GOLD/rtl/map/iol_map_dram.v;
library gate GATE/rtl/common/iol_fifo.v, GATE/rtl/map/iol_map_dram.v;
