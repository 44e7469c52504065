rtl/equalizer/crz_equalizer.sv
