--no-coverage-line
-f dv/cdc/cover/cover.f
