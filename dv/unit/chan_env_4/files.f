-f rtl/crz_pkgif.f
dv/tb/crz_tb_dpi_pkg.sv
dv/tb/crz_tb_if.sv
dv/tb/crz_tb_pkg.sv
dv/unit/chan_env_8/chan_env_tb.sv
dv/model/chan_medium.c
dv/model/wr_model.c
--top-module chan_env_tb
-GLANES=4
