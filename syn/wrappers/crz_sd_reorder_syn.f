-f rtl/crz_pkgif.f
rtl/soft/crz_sd_pkg.sv
rtl/soft/crz_sd_reorder.sv
syn/wrappers/crz_sd_reorder_syn.sv
