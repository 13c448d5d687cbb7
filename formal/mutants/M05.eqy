[gold]
read_slang -I GOLD/rtl/include --blackboxed-module iol_dir_way --blackboxed-module iol_dir_plru --blackboxed-module iol_dir_arb --blackboxed-module iol_dir_popcount --blackboxed-module iol_ram_1r1w --blackboxed-module iol_fifo -G NUM_SETS=4 -G MISS_ENTRIES=4 GOLD/rtl/common/iol_fifo.v GOLD/rtl/common/iol_ram_1r1w.v GOLD/rtl/common/iol_rr_arb.v GOLD/dv/macro_models/fakeregfile_32x46.v GOLD/dv/macro_models/fakeregfile_64x64.v GOLD/dv/macro_models/fakeregfile_128x64.v GOLD/rtl/dir/iol_dir_arb.v GOLD/rtl/dir/iol_dir_way.v GOLD/rtl/dir/iol_dir_plru.v GOLD/rtl/dir/iol_dir_popcount.v GOLD/rtl/dir/iol_dir.v --top iol_dir
prep -top iol_dir
async2sync

[gate]
read_slang -I GATE/rtl/include --blackboxed-module iol_dir_way --blackboxed-module iol_dir_plru --blackboxed-module iol_dir_arb --blackboxed-module iol_dir_popcount --blackboxed-module iol_ram_1r1w --blackboxed-module iol_fifo -G NUM_SETS=4 -G MISS_ENTRIES=4 GATE/rtl/common/iol_fifo.v GATE/rtl/common/iol_ram_1r1w.v GATE/rtl/common/iol_rr_arb.v GATE/dv/macro_models/fakeregfile_32x46.v GATE/dv/macro_models/fakeregfile_64x64.v GATE/dv/macro_models/fakeregfile_128x64.v GATE/rtl/dir/iol_dir_arb.v GATE/rtl/dir/iol_dir_way.v GATE/rtl/dir/iol_dir_plru.v GATE/rtl/dir/iol_dir_popcount.v GATE/rtl/dir/iol_dir.v --top iol_dir
prep -top iol_dir
async2sync

[strategy sat]
use sat
depth 1
