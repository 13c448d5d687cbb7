+incdir+rtl/include
-f rtl/common/common.f
rtl/map/iol_map_count.v
rtl/map/iol_map_dram.v
rtl/map/iol_map_in.v
rtl/map/iol_map_miss.v
rtl/map/iol_map_wb.v
rtl/map/iol_map.v
-f dv/macro_models/macro_models.f
-f dv/sva/common_sva.f
dv/sva/iol_map_chk.sv
