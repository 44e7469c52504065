-f rtl/crz_pkgif.f
rtl/top/crz_gate.sv
dv/unit/gate_qual/tb_gate.sv
--top-module tb_gate
