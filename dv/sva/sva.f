-f dv/sva/common_sva.f
