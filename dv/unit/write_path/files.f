-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
-f rtl/ram/sim_models.f
rtl/ldpc/crz_ldpc_code_pkg.sv
-f rtl/modcode/modcode.f
-f rtl/write/write.f
dv/unit/write_path/crz_write_field_monitor.sv
dv/unit/write_path/tb_write_path.sv
--unroll-count 16
--top-module tb_write_path
