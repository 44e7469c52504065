rtl/fdts/crz_fdts_const.sv
rtl/fdts/crz_fdts_planes.sv
rtl/fdts/crz_fdts_vote.sv
rtl/fdts/crz_fdts_level.sv
rtl/fdts/crz_fdts_lane.sv
rtl/fdts/crz_fdts.sv
rtl/fdts/crz_fdts_checker.sv
