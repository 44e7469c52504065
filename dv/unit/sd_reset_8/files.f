-f dv/unit/sd_common/sd_benches.f
-GLANES=8
-GLIVE=1
-GREPLAY=0
