rtl/pkg/crz_pkg.sv
rtl/if/crz_sample_if.sv
rtl/if/crz_decision_if.sv
rtl/if/crz_acq_if.sv
rtl/if/crz_frame_if.sv
rtl/if/crz_llr_if.sv
rtl/if/crz_axis_if.sv
rtl/if/crz_apb_if.sv
rtl/if/crz_cfg_if.sv
rtl/if/crz_gate_if.sv
rtl/if/crz_zone_ctl_if.sv
rtl/if/crz_dec_job_if.sv
rtl/if/crz_llr_rd_if.sv
rtl/if/crz_col_wr_if.sv
rtl/if/crz_desc_if.sv
rtl/if/crz_status_if.sv
rtl/if/crz_retain_if.sv
rtl/if/crz_fmt_mgr_if.sv
