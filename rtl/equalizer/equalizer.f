rtl/equalizer/crz_eq_lms.sv
rtl/equalizer/crz_equalizer.sv
rtl/equalizer/crz_equalizer_checker.sv
