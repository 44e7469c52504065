-f rtl/crz_pkgif.f
rtl/write/crz_crc32.sv
dv/unit/write_crc/tb_write_crc.sv
--top-module tb_write_crc
