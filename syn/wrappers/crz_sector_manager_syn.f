-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
-f rtl/manager/manager.f
syn/wrappers/crz_sector_manager_syn.sv
