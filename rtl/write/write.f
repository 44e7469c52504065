rtl/write/crz_write_pkg.sv
rtl/write/crz_crc32.sv
rtl/write/crz_write_encoder.sv
rtl/write/crz_write_serializer.sv
rtl/write/crz_write_path.sv
rtl/write/crz_write_path_checker.sv
