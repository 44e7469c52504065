-f rtl/crz_pkgif.f
rtl/ldpc/crz_ldpc_code_pkg.sv
-f rtl/modcode/modcode.f
rtl/write/crz_write_pkg.sv
rtl/write/crz_write_encoder.sv
dv/unit/write_encode_time/tb_write_encode_time.sv
--top-module tb_write_encode_time
