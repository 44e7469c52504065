rtl/frontend/crz_fe_defect.sv
rtl/frontend/crz_fe_offset.sv
rtl/frontend/crz_frontend.sv
