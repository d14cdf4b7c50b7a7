-f rtl/nnq.f
-f dv/cover/cover.f
