+incdir+rtl/include
-f rtl/common/common.f
-f dv/macro_models/macro_models.f
rtl/evict/iol_evict.v
dv/sva/iol_evict_chk.sv
