-f dv/unit/sd_common/sd_benches.f
-GLANES=4
-GLIVE=1
-GREPLAY=1
