-f rtl/crz_pkgif.f
rtl/manager/crz_manager_llr_write.sv
syn/wrappers/crz_mgr_llr_write_syn.sv
