[gold]
read_slang -I GOLD/rtl/include -G NUM_SETS=16 GOLD/rtl/common/iol_fifo.v GOLD/rtl/evict/iol_evict.v --top iol_evict
prep -top iol_evict
async2sync

[gate]
read_slang -I GATE/rtl/include -G NUM_SETS=16 GATE/rtl/common/iol_fifo.v GATE/rtl/evict/iol_evict.v --top iol_evict
prep -top iol_evict
async2sync

[strategy sat]
use sat
depth 5
