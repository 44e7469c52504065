-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
rtl/manager/crz_manager_llr_write.sv
rtl/manager/crz_manager_llr_buffer.sv
rtl/manager/crz_manager_llr_store.sv
syn/wrappers/crz_mgr_llr_syn.sv
