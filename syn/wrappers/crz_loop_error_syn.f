-f rtl/crz_pkgif.f
rtl/loops/crz_acq_est_if.sv
rtl/loops/crz_loop_err_if.sv
rtl/loops/crz_loop_error.sv
syn/wrappers/crz_loop_error_syn.sv
