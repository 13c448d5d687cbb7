[gold]
read_slang -I GOLD/rtl/include -G NUM_SETS=4 GOLD/rtl/dir/iol_dir_plru.v GOLD/rtl/dir/iol_dir_decide.v --top iol_dir_decide
prep -flatten -top iol_dir_decide
rename -hide w:* i:* o:* %u %d t:* %x:+[Q] w:* %i %d
opt_clean
async2sync

[gate]
read_slang -I GATE/rtl/include -G NUM_SETS=4 GATE/rtl/dir/iol_dir_plru.v GATE/rtl/dir/iol_dir_decide.v --top iol_dir_decide
prep -flatten -top iol_dir_decide
rename -hide w:* i:* o:* %u %d t:* %x:+[Q] w:* %i %d
opt_clean
async2sync

[strategy sat]
use sat
depth 1
