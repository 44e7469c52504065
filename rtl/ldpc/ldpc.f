rtl/ldpc/crz_ldpc_code_pkg.sv
rtl/ldpc/crz_ldpc_pkg.sv
rtl/ldpc/crz_ldpc_rotate.sv
rtl/ldpc/crz_ldpc_app_mem.sv
rtl/ldpc/crz_ldpc_app_mem_checker.sv
rtl/ldpc/crz_ldpc_state_ram.sv
rtl/ldpc/crz_ldpc_issue.sv
rtl/ldpc/crz_ldpc_layer.sv
rtl/ldpc/crz_ldpc_update.sv
rtl/ldpc/crz_ldpc_syndrome.sv
rtl/ldpc/crz_ldpc_output.sv
rtl/ldpc/crz_ldpc_jobs.sv
rtl/ldpc/crz_ldpc_decoder.sv
rtl/ldpc/crz_ldpc_decoder_checker.sv
