-f rtl/crz_pkgif.f
dv/tb/crz_tb_dpi_pkg.sv
dv/unit/chan_float/chan_float_tb.sv
dv/model/chan_medium.c
dv/model/chan_float.c
--top-module chan_float_tb
