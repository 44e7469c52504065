-f rtl/crz_pkgif.f
rtl/soft/crz_sd_pkg.sv
rtl/soft/crz_sd_bmu_slice.sv
rtl/soft/crz_sd_bmu.sv
rtl/soft/crz_sd_acs.sv
rtl/soft/crz_sd_sova_row.sv
rtl/soft/crz_sd_sova.sv
rtl/soft/crz_sd_window.sv
rtl/soft/crz_sd_engine.sv
syn/wrappers/crz_sd_engine_syn.sv
