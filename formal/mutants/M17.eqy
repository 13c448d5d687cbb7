[gold]
read_slang -I GOLD/rtl/include --blackboxed-module iol_skid --blackboxed-module iol_ram_1r1w -G HOST_ID_W=2 GOLD/rtl/common/iol_skid.v GOLD/rtl/common/iol_rr_arb.v GOLD/rtl/common/iol_ram_1r1w.v GOLD/dv/macro_models/fakeregfile_32x46.v GOLD/dv/macro_models/fakeregfile_64x64.v GOLD/dv/macro_models/fakeregfile_128x64.v GOLD/rtl/host/iol_host_rd.v --top iol_host_rd
prep -top iol_host_rd
async2sync

[gate]
read_slang -I GATE/rtl/include --blackboxed-module iol_skid --blackboxed-module iol_ram_1r1w -G HOST_ID_W=2 GATE/rtl/common/iol_skid.v GATE/rtl/common/iol_rr_arb.v GATE/rtl/common/iol_ram_1r1w.v GATE/dv/macro_models/fakeregfile_32x46.v GATE/dv/macro_models/fakeregfile_64x64.v GATE/dv/macro_models/fakeregfile_128x64.v GATE/rtl/host/iol_host_rd.v --top iol_host_rd
prep -top iol_host_rd
async2sync

[strategy sat]
use sat
depth 1
