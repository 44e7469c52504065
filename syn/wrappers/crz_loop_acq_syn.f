-f rtl/crz_pkgif.f
rtl/loops/crz_loop_fit_pkg.sv
rtl/loops/crz_loop_acq_pkg.sv
rtl/loops/crz_acq_est_if.sv
rtl/loops/crz_loop_acq_window.sv
rtl/loops/crz_loop_acq_reference.sv
rtl/loops/crz_loop_acq_fit.sv
rtl/loops/crz_loop_acq_gain.sv
rtl/loops/crz_loop_acq_refit.sv
rtl/loops/crz_loop_acq.sv
syn/wrappers/crz_loop_acq_syn.sv
