+incdir+rtl/include
-f rtl/common/common.f
rtl/miss/iol_miss_age.v
rtl/miss/iol_miss_cross_age.v
rtl/miss/iol_miss_rx.v
rtl/miss/iol_miss_around.v
rtl/miss/iol_miss_fill.v
rtl/miss/iol_miss_events.v
rtl/miss/iol_miss_replay.v
rtl/miss/iol_miss.v
-f dv/macro_models/macro_models.f
-f dv/sva/common_sva.f
dv/sva/iol_miss_chk.sv
