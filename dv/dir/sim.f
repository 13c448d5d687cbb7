+incdir+rtl/include
-f rtl/common/common.f
-f dv/macro_models/macro_models.f
rtl/dir/iol_dir_arb.v
rtl/dir/iol_dir_way.v
rtl/dir/iol_dir_plru.v
rtl/dir/iol_dir_popcount.v
rtl/dir/iol_dir_decide.v
rtl/dir/iol_dir_count.v
rtl/dir/iol_dir.v
dv/sva/iol_dir_chk.sv
dv/sva/iol_dir_count_chk.sv
