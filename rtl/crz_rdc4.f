-f rtl/crz_rdc.f
rtl/top/crz_rdc4.sv
