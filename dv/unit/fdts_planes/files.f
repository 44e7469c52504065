-f rtl/crz_pkgif.f
rtl/fdts/crz_fdts_const.sv
rtl/fdts/crz_fdts_planes.sv
rtl/fdts/crz_fdts_vote.sv
rtl/fdts/crz_fdts_level.sv
rtl/fdts/crz_fdts_lane.sv
dv/unit/fdts_planes/tb_fdts_planes.sv
--top-module tb_fdts_planes
