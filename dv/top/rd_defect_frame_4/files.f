-f dv/tb/chip_tb.f
-GLANES=4
