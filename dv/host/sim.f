+incdir+rtl/include
-f rtl/common/common.f
rtl/host/iol_host_split.v
rtl/host/iol_host_table.v
rtl/host/iol_host_rd.v
rtl/host/iol_host_wr.v
rtl/host/iol_host.v
-f dv/macro_models/macro_models.f
-f dv/sva/common_sva.f
dv/sva/iol_host_chk.sv
dv/sva/iol_host_split_chk.sv
