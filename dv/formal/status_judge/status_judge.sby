[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top crz_status_judge_formal crz_pkg.sv crz_status_judge.sv crz_status_judge_formal.sv
prep -top crz_status_judge_formal

[files]
../../../rtl/pkg/crz_pkg.sv
../../../rtl/output/crz_status_judge.sv
crz_status_judge_formal.sv
