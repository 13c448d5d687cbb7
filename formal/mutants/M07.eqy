[gold]
read_slang -I GOLD/rtl/include -G NUM_DIES=2 -G BLOCKS=4 -G PAGES=4 -G MAP_LINES=16 -G LOGICAL_FRAMES=256 GOLD/rtl/common/iol_fifo.v GOLD/rtl/common/iol_skid.v GOLD/rtl/common/iol_rr_arb.v GOLD/dv/macro_models/fakeregfile_32x46.v GOLD/dv/macro_models/fakeregfile_64x64.v GOLD/dv/macro_models/fakeregfile_128x64.v GOLD/rtl/common/iol_ram_1r1w.v GOLD/rtl/common/iol_ram_sp.v GOLD/rtl/map/iol_map_count.v GOLD/rtl/map/iol_map_dram.v GOLD/rtl/map/iol_map.v --top iol_map
prep -top iol_map
memory
flatten
opt -fast
async2sync

[gate]
read_slang -I GATE/rtl/include -G NUM_DIES=2 -G BLOCKS=4 -G PAGES=4 -G MAP_LINES=16 -G LOGICAL_FRAMES=256 GATE/rtl/common/iol_fifo.v GATE/rtl/common/iol_skid.v GATE/rtl/common/iol_rr_arb.v GATE/dv/macro_models/fakeregfile_32x46.v GATE/dv/macro_models/fakeregfile_64x64.v GATE/dv/macro_models/fakeregfile_128x64.v GATE/rtl/common/iol_ram_1r1w.v GATE/rtl/common/iol_ram_sp.v GATE/rtl/map/iol_map_count.v GATE/rtl/map/iol_map_dram.v GATE/rtl/map/iol_map.v --top iol_map
prep -top iol_map
memory
flatten
opt -fast
async2sync

[strategy sat]
use sat
depth 5
