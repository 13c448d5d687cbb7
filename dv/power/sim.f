+incdir+rtl/include
-f rtl/common/common.f
rtl/power/iol_power_table_write.v
rtl/power/iol_power_table_restore.v
rtl/power/iol_power_ckpt_copy.v
rtl/power/iol_power_ckpt.v
-f dv/macro_models/macro_models.f
-f dv/sva/common_sva.f
dv/sva/iol_power_ckpt_chk.sv
