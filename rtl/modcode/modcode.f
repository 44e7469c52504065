rtl/modcode/crz_mod_count_pkg.sv
rtl/modcode/crz_mod_pkg.sv
rtl/modcode/crz_mod_encoder.sv
rtl/modcode/crz_mod_decoder.sv
rtl/modcode/crz_mod_encoder_checker.sv
