-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
rtl/ldpc/crz_ldpc_code_pkg.sv
rtl/ldpc/crz_ldpc_pkg.sv
rtl/ldpc/crz_ldpc_app_mem.sv
rtl/ldpc/crz_ldpc_state_ram.sv
rtl/ldpc/crz_ldpc_issue.sv
syn/wrappers/crz_dec_issue_syn.sv
