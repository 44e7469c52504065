-f rtl/crz_pkgif.f
dv/tb/crz_tb_dpi_pkg.sv
dv/unit/chan_snr/chan_snr_tb.sv
dv/model/chan_medium.c
dv/model/chan_check.c
--top-module chan_snr_tb
