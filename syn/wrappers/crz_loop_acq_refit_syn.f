-f rtl/crz_pkgif.f
rtl/loops/crz_loop_fit_pkg.sv
rtl/loops/crz_loop_acq_pkg.sv
rtl/loops/crz_loop_acq_refit.sv
syn/wrappers/crz_loop_acq_refit_syn.sv
