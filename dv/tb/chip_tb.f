-f rtl/crz_rdc.f
rtl/top/crz_rdc8.sv
rtl/top/crz_rdc4.sv
-f rtl/ram/sim_models.f
dv/tb/crz_tb_dpi_pkg.sv
dv/tb/crz_tb_if.sv
dv/tb/crz_tb_pkg.sv
dv/tb/crz_tb_dut.sv
dv/top/rd_common/crz_rd_dpi_pkg.sv
dv/top/rd_common/crz_rd_trace.sv
dv/top/ctl_common/ctl_bench.sv
dv/top/ctl_common/rst_bench.sv
dv/top/wr_common/wr_back_to_back_bench.sv
dv/top/wr_common/wr_errors_bench.sv
dv/top/wr_common/wr_status_bench.sv
dv/top/ctl_common/ctl_wr_benches.sv
dv/top/rd_common/crz_rd_tb.sv
+define+CRZ_TB_BENCHES
-f dv/model/read_model.f
--top-module crz_rd_tb
