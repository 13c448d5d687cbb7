+incdir+rtl/include
-f rtl/common/common.f
rtl/power/iol_power_table_write.v
rtl/power/iol_power_table_restore.v
-f dv/macro_models/macro_models.f
-f dv/sva/common_sva.f
