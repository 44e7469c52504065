-f rtl/crz_pkgif.f
rtl/soft/crz_sd_pkg.sv
rtl/soft/crz_sd_sova_row.sv
rtl/soft/crz_sd_sova.sv
syn/wrappers/crz_sd_sova_syn.sv
