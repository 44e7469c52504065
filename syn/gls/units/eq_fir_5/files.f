-f dv/unit/eq_tb/eq_benches.f
-GLANES=5
