rtl/soft/crz_sd_pkg.sv
rtl/soft/crz_sd_bmu_slice.sv
rtl/soft/crz_sd_bmu.sv
rtl/soft/crz_sd_acs.sv
rtl/soft/crz_sd_sova_row.sv
rtl/soft/crz_sd_sova.sv
rtl/soft/crz_sd_window.sv
rtl/soft/crz_sd_engine.sv
rtl/soft/crz_sd_dispatch.sv
rtl/soft/crz_sd_reorder.sv
rtl/soft/crz_soft_detector.sv
rtl/soft/crz_sd_acs_checker.sv
rtl/soft/crz_sd_engine_checker.sv
rtl/soft/crz_soft_detector_checker.sv
