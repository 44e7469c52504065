-f rtl/crz_pkgif.f
rtl/manager/crz_manager_erase.sv
syn/wrappers/crz_mgr_erase_syn.sv
