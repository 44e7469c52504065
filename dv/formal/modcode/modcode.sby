[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL --top crz_mod_encoder_formal crz_pkg.sv crz_mod_count_pkg.sv crz_mod_pkg.sv crz_mod_encoder.sv crz_mod_encoder_formal.sv
prep -top crz_mod_encoder_formal

[files]
../../../rtl/pkg/crz_pkg.sv
../../../rtl/modcode/crz_mod_count_pkg.sv
../../../rtl/modcode/crz_mod_pkg.sv
../../../rtl/modcode/crz_mod_encoder.sv
crz_mod_encoder_formal.sv
