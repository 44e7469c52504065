-f dv/unit/loop_tb/loop_benches.f
-GLANES=8
