-f rtl/crz_pkgif.f
dv/tb/crz_tb_dpi_pkg.sv
dv/unit/chan_wr_model/chan_wr_model_tb.sv
dv/model/chan_medium.c
dv/model/wr_model.c
dv/model/wr_check.c
dv/model/read_layout.c
--top-module chan_wr_model_tb
