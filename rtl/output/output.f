rtl/output/crz_status_judge.sv
rtl/output/crz_read_output.sv
rtl/output/crz_read_output_checker.sv
