-f rtl/iol_top.f
-f dv/macro_models/macro_models.f
-f dv/sva/sva.f
