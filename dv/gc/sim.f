+incdir+rtl/include
-f rtl/common/common.f
-f dv/macro_models/macro_models.f
rtl/gc/iol_gc_frame.v
rtl/gc/iol_gc_pair.v
rtl/gc/iol_gc_victim.v
rtl/gc/iol_gc.v
dv/sva/iol_gc_chk.sv
