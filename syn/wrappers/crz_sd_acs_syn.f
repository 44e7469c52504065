-f rtl/crz_pkgif.f
rtl/soft/crz_sd_pkg.sv
rtl/soft/crz_sd_acs.sv
syn/wrappers/crz_sd_acs_syn.sv
