-f rtl/crz_pkgif.f
rtl/top/crz_gate.sv
syn/wrappers/crz_gate_syn.sv
