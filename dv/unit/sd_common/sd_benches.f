-f rtl/crz_pkgif.f
-f rtl/soft/soft.f
dv/unit/sd_common/crz_sd_tb.sv
dv/unit/sd_common/crz_sd_short_tb.sv
dv/unit/sd_common/crz_sd_benches.sv
dv/model/read_layout.c
dv/model/read_sova.c
--top-module crz_sd_benches
