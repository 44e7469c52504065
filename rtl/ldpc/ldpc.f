rtl/ldpc/crz_ldpc_code_pkg.sv
