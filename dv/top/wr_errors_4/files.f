-f rtl/ram/sim_models.f
-f rtl/crz_rdc8.f
rtl/top/crz_rdc4.sv
dv/tb/crz_tb_dpi_pkg.sv
dv/tb/crz_tb_if.sv
dv/tb/crz_tb_pkg.sv
dv/tb/crz_tb_dut.sv
dv/top/wr_common/wr_errors_tb.sv
dv/model/chan_medium.c
dv/model/wr_model.c
--top-module wr_errors_tb
-GLANES=4
