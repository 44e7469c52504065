-f rtl/crz_pkgif.f
-f rtl/soft/soft.f
dv/unit/sd_common/crz_sd_tb.sv
dv/model/read_layout.c
dv/model/read_sova.c
-GLANES=4
-GLIVE=1
-GREPLAY=1
--top-module crz_sd_tb
