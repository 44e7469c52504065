dv/coverage/crz_control_cover.sv
dv/coverage/crz_control_zones_cover.sv
dv/coverage/crz_eq_lms_cover.sv
dv/coverage/crz_format_cover.sv
dv/coverage/crz_frontend_cover.sv
dv/coverage/crz_gain_loop_cover.sv
dv/coverage/crz_gate_cover.sv
dv/coverage/crz_ldpc_decoder_cover.sv
dv/coverage/crz_manager_slots_cover.sv
dv/coverage/crz_read_output_cover.sv
dv/coverage/crz_sector_manager_cover.sv
dv/coverage/crz_status_merge_cover.sv
dv/coverage/crz_timing_loop_cover.sv
dv/coverage/crz_write_path_cover.sv
