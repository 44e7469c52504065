-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
-f rtl/ram/sim_models.f
rtl/ldpc/crz_ldpc_code_pkg.sv
-f rtl/modcode/modcode.f
-f rtl/write/write.f
dv/tb/crz_tb_dpi_pkg.sv
dv/unit/write_path/crz_write_field_monitor.sv
dv/unit/write_path/tb_write_path.sv
+define+TB_LANES=4
dv/model/chan_medium.c
dv/model/wr_model.c
dv/model/wr_check.c
dv/model/read_layout.c
--unroll-count 16
--top-module tb_write_path
