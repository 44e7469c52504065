-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
rtl/ldpc/crz_ldpc_code_pkg.sv
-f rtl/modcode/modcode.f
-f rtl/write/write.f
syn/wrappers/crz_write_path_syn.sv
