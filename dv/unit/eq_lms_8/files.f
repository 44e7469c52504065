-f rtl/crz_pkgif.f
-f rtl/equalizer/equalizer.f
dv/unit/eq_tb/tb_eq_lms.sv
-GLANES=8
--top-module tb_eq_lms
