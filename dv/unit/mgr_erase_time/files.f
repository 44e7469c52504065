-f rtl/crz_pkgif.f
rtl/manager/crz_manager_erase.sv
rtl/manager/crz_manager_erase_checker.sv
dv/unit/mgr_erase_time/tb_erase_time.sv
--top-module tb_erase_time
