rtl/control/crz_control_unpack.sv
rtl/control/crz_control_zones.sv
rtl/control/crz_control_zones_checker.sv
rtl/control/crz_control_stats.sv
rtl/control/crz_control.sv
rtl/control/crz_control_checker.sv
