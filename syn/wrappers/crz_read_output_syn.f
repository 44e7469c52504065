-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
-f rtl/common/common.f
-f rtl/modcode/modcode.f
rtl/write/crz_crc32.sv
-f rtl/output/output.f
syn/wrappers/crz_read_output_syn.sv
