rtl/manager/crz_manager_pkg.sv
rtl/manager/crz_manager_table_if.sv
rtl/manager/crz_manager_llr_write.sv
rtl/manager/crz_manager_llr_buffer.sv
rtl/manager/crz_manager_llr_store.sv
rtl/manager/crz_manager_samples.sv
rtl/manager/crz_manager_replay.sv
rtl/manager/crz_manager_desc.sv
rtl/manager/crz_manager_erase.sv
rtl/manager/crz_manager_retain.sv
rtl/manager/crz_manager_slots.sv
rtl/manager/crz_manager_scheduler.sv
rtl/manager/crz_manager_status.sv
rtl/manager/crz_sector_manager.sv
rtl/manager/crz_manager_slots_checker.sv
rtl/manager/crz_manager_scheduler_checker.sv
rtl/manager/crz_manager_status_checker.sv
rtl/manager/crz_manager_erase_checker.sv
rtl/manager/crz_sector_manager_checker.sv
