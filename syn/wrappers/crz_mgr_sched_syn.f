-f rtl/crz_pkgif.f
rtl/manager/crz_manager_pkg.sv
rtl/manager/crz_manager_table_if.sv
rtl/manager/crz_manager_scheduler.sv
syn/wrappers/crz_mgr_sched_syn.sv
