+incdir+rtl/include
-f rtl/common/common.f
-f dv/macro_models/macro_models.f
-f dv/sva/common_sva.f
