[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top crz_sd_pm_formal crz_pkg.sv crz_sd_pkg.sv crz_sd_acs.sv crz_sd_pm_formal.sv
prep -top crz_sd_pm_formal

[files]
../../../rtl/pkg/crz_pkg.sv
../../../rtl/soft/crz_sd_pkg.sv
../../../rtl/soft/crz_sd_acs.sv
crz_sd_pm_formal.sv
