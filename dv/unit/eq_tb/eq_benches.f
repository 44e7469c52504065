-f rtl/crz_pkgif.f
-f rtl/equalizer/equalizer.f
dv/unit/eq_tb/tb_equalizer.sv
dv/unit/eq_tb/tb_eq_lms.sv
dv/unit/eq_tb/crz_eq_benches.sv
--top-module crz_eq_benches
