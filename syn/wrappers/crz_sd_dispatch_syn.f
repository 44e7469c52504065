-f rtl/crz_pkgif.f
rtl/soft/crz_sd_pkg.sv
rtl/soft/crz_sd_dispatch.sv
syn/wrappers/crz_sd_dispatch_syn.sv
