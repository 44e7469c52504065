-f rtl/crz_pkgif.f
-f rtl/fdts/fdts.f
dv/unit/fdts_tb/tb_fdts.sv
-GLANES=4
--top-module tb_fdts
