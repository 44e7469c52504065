-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
rtl/manager/crz_manager_llr_buffer.sv
syn/wrappers/crz_mgr_llr_buffer_syn.sv
