-f rtl/crz_rdc.f
rtl/top/crz_rdc8.sv
rtl/top/crz_rdc4.sv
-f rtl/ram/sim_models.f
-GLANES=8
dv/tb/crz_tb_dpi_pkg.sv
dv/tb/crz_tb_if.sv
dv/tb/crz_tb_pkg.sv
dv/tb/crz_tb_dut.sv
dv/top/rd_common/crz_rd_dpi_pkg.sv
dv/top/rd_common/crz_rd_tb.sv
dv/model/read_layout.c
dv/model/read_output.c
dv/model/read_sova.c
dv/model/read_live.c
dv/model/read_lms.c
dv/model/read_loops.c
dv/model/read_format.c
dv/model/read_ldpc.c
dv/model/read_chain.c
dv/model/wr_model.c
dv/model/chan_medium.c
dv/model/chan_float.c
dv/model/chan_check.c
--top-module crz_rd_tb
