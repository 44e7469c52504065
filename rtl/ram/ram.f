rtl/ram/crz_ram_sp.sv
rtl/ram/crz_ram_1r1w.sv
rtl/ram/crz_ram_checker.sv
