-f rtl/crz_pkgif.f
-f rtl/ram/sim_models.f
-f rtl/ram/ram.f
-f rtl/common/common.f
-f rtl/modcode/modcode.f
rtl/write/crz_crc32.sv
-f rtl/output/output.f
dv/unit/out_sector/tb_read_output.sv
--top-module tb_read_output
