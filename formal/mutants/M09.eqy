[gold]
read_slang -I GOLD/rtl/include -G LOGICAL_FRAMES=2000 GOLD/rtl/common/iol_fifo.v GOLD/rtl/map/iol_map_dram.v --top iol_map_dram
prep -top iol_map_dram
async2sync

[gate]
read_slang -I GATE/rtl/include -G LOGICAL_FRAMES=2000 GATE/rtl/common/iol_fifo.v GATE/rtl/map/iol_map_dram.v --top iol_map_dram
prep -top iol_map_dram
async2sync

[strategy sat]
use sat
depth 5
