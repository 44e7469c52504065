[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 15
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top crz_mgr_slots_formal crz_pkg.sv crz_manager_pkg.sv crz_fmt_mgr_if.sv crz_frame_if.sv crz_dec_job_if.sv crz_cfg_if.sv crz_retain_if.sv crz_manager_table_if.sv crz_manager_slots.sv crz_manager_scheduler.sv crz_manager_retain.sv crz_mgr_slots_formal.sv
prep -top crz_mgr_slots_formal

# Let time take any value in every clock, so that a stop time can pass at any point
abstract -state w:u_slots.now w:u_slots.sector_stop w:sector_table.sector_left w:sector_table.sector_need w:sector_table.stop_before

[files]
../../../rtl/pkg/crz_pkg.sv
../../../rtl/manager/crz_manager_pkg.sv
../../../rtl/if/crz_fmt_mgr_if.sv
../../../rtl/if/crz_frame_if.sv
../../../rtl/if/crz_dec_job_if.sv
../../../rtl/if/crz_cfg_if.sv
../../../rtl/if/crz_retain_if.sv
../../../rtl/manager/crz_manager_table_if.sv
../../../rtl/manager/crz_manager_slots.sv
../../../rtl/manager/crz_manager_scheduler.sv
../../../rtl/manager/crz_manager_retain.sv
crz_mgr_slots_formal.sv
