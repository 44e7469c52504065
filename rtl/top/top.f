rtl/top/crz_gate.sv
rtl/top/crz_status_merge.sv
rtl/top/crz_core.sv
