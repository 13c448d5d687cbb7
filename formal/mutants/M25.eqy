[gold]
read_slang -I GOLD/rtl/include --blackboxed-module iol_pgw_frame --blackboxed-module iol_pgw_stream --blackboxed-module iol_ram_1r1w --blackboxed-module iol_fifo --blackboxed-module iol_skid -G NUM_DIES=4 -G NUM_SETS=16 GOLD/rtl/common/iol_fifo.v GOLD/rtl/common/iol_skid.v GOLD/rtl/common/iol_rr_arb.v GOLD/rtl/common/iol_crc32c_256.v GOLD/rtl/common/iol_ram_1r1w.v GOLD/dv/macro_models/fakeregfile_32x46.v GOLD/dv/macro_models/fakeregfile_64x64.v GOLD/dv/macro_models/fakeregfile_128x64.v GOLD/rtl/pgw/iol_pgw_frame.v GOLD/rtl/pgw/iol_pgw_stream.v GOLD/rtl/pgw/iol_page_writer.v --top iol_page_writer
prep -top iol_page_writer
async2sync

[gate]
read_slang -I GATE/rtl/include --blackboxed-module iol_pgw_frame --blackboxed-module iol_pgw_stream --blackboxed-module iol_ram_1r1w --blackboxed-module iol_fifo --blackboxed-module iol_skid -G NUM_DIES=4 -G NUM_SETS=16 GATE/rtl/common/iol_fifo.v GATE/rtl/common/iol_skid.v GATE/rtl/common/iol_rr_arb.v GATE/rtl/common/iol_crc32c_256.v GATE/rtl/common/iol_ram_1r1w.v GATE/dv/macro_models/fakeregfile_32x46.v GATE/dv/macro_models/fakeregfile_64x64.v GATE/dv/macro_models/fakeregfile_128x64.v GATE/rtl/pgw/iol_pgw_frame.v GATE/rtl/pgw/iol_pgw_stream.v GATE/rtl/pgw/iol_page_writer.v --top iol_page_writer
prep -top iol_page_writer
async2sync

[strategy sat]
use sat
depth 1
