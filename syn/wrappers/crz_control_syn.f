-f rtl/crz_pkgif.f
-f rtl/ram/ram.f
-f rtl/control/control.f
syn/wrappers/crz_control_syn.sv
