-f rtl/crz_pkgif.f
rtl/soft/crz_sd_pkg.sv
rtl/soft/crz_sd_bmu_slice.sv
rtl/soft/crz_sd_bmu.sv
syn/wrappers/crz_sd_bmu_syn.sv
