-f rtl/crz_rdc.f
rtl/top/crz_rdc8.sv
rtl/top/crz_rdc4.sv
-f rtl/ram/sim_models.f
-GLANES=4
dv/tb/crz_tb_dpi_pkg.sv
dv/tb/crz_tb_if.sv
dv/tb/crz_tb_pkg.sv
dv/tb/crz_tb_dut.sv
dv/top/rd_common/crz_rd_dpi_pkg.sv
dv/top/rd_common/crz_rd_tb.sv
-f dv/model/read_model.f
--top-module crz_rd_tb
