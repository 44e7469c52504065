-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
-f rtl/ram/sim_models.f
-f rtl/control/control.f
dv/unit/control_regs/crz_regs_tb_pkg.sv
dv/unit/control_common/crz_control_tb_pkg.sv
dv/unit/control_apb/crz_control_apb_tb.sv
dv/unit/control_regs/crz_control_regs_tb.sv
dv/unit/control_stats/crz_control_stats_tb.sv
dv/unit/control_zones/crz_control_zones_tb.sv
dv/unit/control_common/crz_control_benches.sv
--top-module crz_control_benches
