-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
-f rtl/ram/sim_models.f
dv/unit/ram_wrappers/crz_ram_sp_check.sv
dv/unit/ram_wrappers/crz_ram_1r1w_check.sv
dv/unit/ram_wrappers/crz_ram_wrappers_tb.sv
--top-module crz_ram_wrappers_tb
