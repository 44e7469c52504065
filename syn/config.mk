# OpenROAD flow configuration shared by every block

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# Every macro shape that the RAM wrappers can pick
ALL_MACROS := fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 fakeram7_256x32 \
	fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeregfile_128x64 \
	fakeregfile_64x64 fakeregfile_32x46

# Layout pieces in the order that make pnr runs them. A piece is named after its top module
# unless _TOP names another one.
PNR_PIECES := crz_mod_encoder crz_mod_decoder crz_control_syn crz_fdts_syn crz_sd_acs_syn

# Piece parameters: file list, macros, top parameters (_PARAMS), utilization or die size,
# placement density, timing repair without the buffer cap (_UNCAPPED_REPAIR), and mapping with
# the area script (_ABC_AREA)
crz_mod_encoder_FLIST := rtl/crz_pkgif.f rtl/modcode/modcode.f
crz_mod_decoder_FLIST := rtl/crz_pkgif.f rtl/modcode/modcode.f

crz_control_syn_FLIST := syn/wrappers/crz_control_syn.f
crz_control_syn_MACROS := fakeram7_256x32
crz_control_syn_UTILIZATION := 30
crz_control_syn_DENSITY := 0.50

# The ACS brings 2,212 signals out to pins and sends each path metric to four states, so it gets
# the spread-out core that routed the FDTS. Its hold repair at the fast corner needs more buffers
# than the flow's cap of 20 % of the instances.
crz_sd_acs_syn_FLIST := syn/wrappers/crz_sd_acs_syn.f
crz_sd_acs_syn_UTILIZATION := 25
crz_sd_acs_syn_DENSITY := 0.45
crz_sd_acs_syn_UNCAPPED_REPAIR := 1
# Its path metric compares came out of repair 11 ps short after global routing, so repair works
# to a margin and runs its last pass as the estimator's reference piece does
crz_sd_acs_syn_SETUP_MARGIN := 30
crz_sd_acs_syn_LAST_GASP := 1

# Soft-detector pieces. The branch metrics are laid out with SLICES of their eight pattern
# slices and the SOVA with ROWS of its 16 state rows, and the window piece is the engine without
# its BMU, ACS and SOVA. The dispatch and reorder pieces hold the replay source, which has the
# a-priori values and the hold, without the engines.
# The BMU, ACS and SOVA have no lane parameter, so the 4-lane build has its own window,
# dispatch and reorder pieces only.
PNR_PIECES += crz_sd_bmu_syn crz_sd_sova_syn crz_sd_window_syn crz_sd_dispatch_syn
PNR_PIECES += crz_sd_reorder_syn
SYNTH_PIECES += crz_sd_window4_syn crz_sd_dispatch4_syn crz_sd_reorder4_syn

# One slice synthesized to 17,432 cells and the rest of the BMU to 2,525, so two slices would come
# too close to the cap
crz_sd_bmu_syn_FLIST := syn/wrappers/crz_sd_bmu_syn.f
crz_sd_bmu_syn_PARAMS := SLICES 1

# The SOVA brings 1,388 signals out to pins, so its core is sized for them as that of the ACS
crz_sd_sova_syn_FLIST := syn/wrappers/crz_sd_sova_syn.f
crz_sd_sova_syn_PARAMS := ROWS 4
crz_sd_sova_syn_UTILIZATION := 30

# The window piece synthesized to 39,760 cells with 7,610 flops, which hold its two window stores
# and two LLR halves
crz_sd_window_syn_FLIST := syn/wrappers/crz_sd_window_syn.f
crz_sd_window_syn_PARAMS := LANES 8 SHARED 0
crz_sd_window_syn_UTILIZATION := 35
# The 4-lane window synthesized to 40,798 cells, above the cap, and has nothing to reduce in
# replication, so it is not laid out
crz_sd_window4_syn_FLIST := syn/wrappers/crz_sd_window_syn.f
crz_sd_window4_syn_TOP := crz_sd_window_syn
crz_sd_window4_syn_PARAMS := LANES 4 SHARED 1

crz_sd_dispatch_syn_FLIST := syn/wrappers/crz_sd_dispatch_syn.f
crz_sd_dispatch_syn_PARAMS := LANES 8 SHARED 0 SOURCE 1 HOLD 1
crz_sd_dispatch4_syn_FLIST := syn/wrappers/crz_sd_dispatch_syn.f
crz_sd_dispatch4_syn_TOP := crz_sd_dispatch_syn
crz_sd_dispatch4_syn_PARAMS := LANES 4 SHARED 1 SOURCE 1 HOLD 1

crz_sd_reorder_syn_FLIST := syn/wrappers/crz_sd_reorder_syn.f
crz_sd_reorder_syn_PARAMS := LANES 8 SHARED 0 SOURCE 1
crz_sd_reorder4_syn_FLIST := syn/wrappers/crz_sd_reorder_syn.f
crz_sd_reorder4_syn_TOP := crz_sd_reorder_syn
crz_sd_reorder4_syn_PARAMS := LANES 4 SHARED 1 SOURCE 1

# The FDTS stopped twice in detailed routing at about 6,000 violations with 40 % utilization and
# 0.60 density. Its plane tests fan every product out to many compares, so the cells are spread.
# It has 49,023 cells at 8 lanes, above the cap, and the lanes differ only in replication, so the
# piece is the 4-lane detector (27,370 cells in the unit synthesis).
crz_fdts_syn_FLIST := syn/wrappers/crz_fdts_syn.f
crz_fdts_syn_PARAMS := LANES 4
crz_fdts_syn_UTILIZATION := 25
crz_fdts_syn_DENSITY := 0.45

# Sector manager and LDPC decoder pieces. The manager is laid out sub-unit by sub-unit at its
# full size, and the decoder whole at a reduced lifting size.
PNR_PIECES += crz_mgr_slots_syn crz_mgr_sched_syn crz_mgr_erase_syn crz_ldpc_decoder_syn
PNR_PIECES += crz_mgr_llr_write_syn crz_mgr_llr_buffer_syn

# The slot table brings 4,763 signals out to pins, which did not fit around the die at 40 % or at
# 20 % utilization. At 17 % the pins fit, and the run stops in the hold repair of clock-tree
# synthesis, because about 2,800 input ports feed flops directly.
crz_mgr_slots_syn_FLIST := syn/wrappers/crz_mgr_slots_syn.f
crz_mgr_slots_syn_PARAMS := LANES 8
crz_mgr_slots_syn_UTILIZATION := 17

# The scheduler has 1,350 pins and about as many cells, and the erase engine 3,617 pins. Their
# dies are sized for the pins instead (_DIE_SIZE, side in um), so that about a third of the
# pin positions stay free.
crz_mgr_sched_syn_FLIST := syn/wrappers/crz_mgr_sched_syn.f
crz_mgr_sched_syn_PARAMS := LANES 8
crz_mgr_sched_syn_DIE_SIZE := 52
crz_mgr_sched_syn_DENSITY := 0.40

# The erase engine's die is sized for its pins and leaves room for hold buffers, so its repair
# runs without the buffer cap from the first run on
crz_mgr_erase_syn_FLIST := syn/wrappers/crz_mgr_erase_syn.f
crz_mgr_erase_syn_DIE_SIZE := 136
crz_mgr_erase_syn_DENSITY := 0.45
crz_mgr_erase_syn_UNCAPPED_REPAIR := 1

# The LLR buffer with both writers synthesized to 107,164 cells, so the buffer is laid out with
# one of its three slots and one writer stands for both. Pieces of SYNTH_PIECES have synth- and
# gls- targets but are not laid out.
crz_mgr_llr_write_syn_FLIST := syn/wrappers/crz_mgr_llr_write_syn.f
crz_mgr_llr_write_syn_PARAMS := LANES 8

crz_mgr_llr_buffer_syn_FLIST := syn/wrappers/crz_mgr_llr_buffer_syn.f
crz_mgr_llr_buffer_syn_MACROS := fakeram7_64x28 fakeram7_256x256
crz_mgr_llr_buffer_syn_PARAMS := SLOTS 1
# Every write port is driven directly by a flop of a writer (crz_manager_llr_write), through the
# store that only connects the two, so the writes arrive at 10 % of the period as the estimator
# inputs do. The slot compare and the steering to the macro pins then have the rest.
crz_mgr_llr_buffer_syn_PORT_BUDGETS := write_* in 0.10

# The decoder is laid out whole at a lifting size of 8 instead of 256, because it synthesized to
# 78,104 cells at 32 and 24,851 at 8. Every stage keeps its width and pipeline depth, and only the
# lanes, rotator rows and macro columns shrink, so the piece leaves out 31 of every 32 lanes and
# nothing else. Its memories stay macros as in the product: three 64x25 macros for each of the
# eight APP banks, three 32x46 register files for the check state, four 128x64 for the message
# signs and two 64x64 for the message buffer. The 33 macros take more area than the cells, so the
# core is filled to 30 %.
crz_ldpc_decoder_syn_FLIST := syn/wrappers/crz_ldpc_decoder_syn.f
crz_ldpc_decoder_syn_PARAMS := Z 8
crz_ldpc_decoder_syn_MACROS := fakeram7_64x25 fakeregfile_32x46 fakeregfile_128x64 \
	fakeregfile_64x64
crz_ldpc_decoder_syn_UTILIZATION := 30

# The sector manager whole at a lifting size of 8 and 2 LLR slots synthesized to 61,682 cells
# with +396 ps of slack before placement, so it is not laid out yet and the sub-unit pieces stay.
# Most of the rest is replication that Z and SLOTS do not reach: the 16 descriptor queue entries
# (9,741 cells) and the 16 erasure ranges held for each slot, the retained slot and the erase
# engine. The samples take 24 2048x39 macros and the LLR and a-priori buffers 28 64x25 macros.
SYNTH_PIECES += crz_sector_manager_syn
crz_sector_manager_syn_FLIST := syn/wrappers/crz_sector_manager_syn.f
crz_sector_manager_syn_PARAMS := LANES 8 SLOTS 2 Z 8
crz_sector_manager_syn_MACROS := fakeram7_2048x39 fakeram7_64x25

# The loops. The acquisition estimator keeps most of its cells at 4 lanes, so it cannot be
# reduced in replication. It is synthesized and checked at gate level here and stays out of
# PNR_PIECES while it is larger than a piece can be.
PNR_PIECES += crz_timing_loop_syn crz_gain_loop_syn
SYNTH_PIECES += crz_loop_acq_syn

# The estimator is mapped with the flow's area script, as in the unit runs, because mapping it
# with the speed script had not finished after 12 minutes
crz_loop_acq_syn_FLIST := syn/wrappers/crz_loop_acq_syn.f
crz_loop_acq_syn_ABC_AREA := 1
crz_loop_acq_syn_PARAMS := LANES 8

# The gain value of the estimator reaches the accumulator of the gain loop in the same clock. The
# period is split by the logic that each side holds on that path: 510 ps in the estimator (from
# the start of the adc stream to est_gain_value, in the estimator piece) and 159 ps in the gain
# loop (to the accumulator with its setup, in the gain loop piece), so the estimator takes 76 %
# and the gain loop 24 %. The figures come from the piece syntheses, and the group synthesis of
# the loops was not run for them.
crz_loop_acq_syn_PORT_BUDGETS := est_gain_value* out 0.24
crz_gain_loop_syn_PORT_BUDGETS := est_gain_value* in 0.76

# Sub-units of the acquisition estimator, mapped with the area script like the whole estimator.
# An input that a register drives directly in the chip (the first alignment register of crz_core
# for next_data, a register of another sub-unit or of the estimator for the rest) arrives 10 % of
# the period after the clock edge, the clock-to-output delay with room for the wire between
# pieces, because the far side holds no logic.
# The window, the reference, the gain and the second-pass store are laid out. The fit stays
# synthesized only until it meets both limits.
PNR_PIECES += crz_loop_acq_window_syn crz_loop_acq_reference_syn crz_loop_acq_gain_syn
PNR_PIECES += crz_loop_acq_refit_syn
SYNTH_PIECES += crz_loop_acq_fit_syn

crz_loop_acq_window_syn_FLIST := syn/wrappers/crz_loop_acq_window_syn.f
crz_loop_acq_window_syn_ABC_AREA := 1
crz_loop_acq_window_syn_PARAMS := LANES 8

crz_loop_acq_reference_syn_FLIST := syn/wrappers/crz_loop_acq_reference_syn.f
crz_loop_acq_reference_syn_ABC_AREA := 1
crz_loop_acq_reference_syn_PARAMS := LANES 8
# Its path from next_data to stage_d_like came out of repair 3.5 ps short once global routing
# gave the wires, so repair works to a margin of its own and runs its last pass
crz_loop_acq_reference_syn_SETUP_MARGIN := 30
crz_loop_acq_reference_syn_LAST_GASP := 1
crz_loop_acq_reference_syn_PORT_BUDGETS := next_data* in 0.10 estimate_prev* in 0.10 \
	window_i* in 0.10 window_q* in 0.10 window_gain* in 0.10 window_angle* in 0.10 \
	first_index* in 0.10 index_last* in 0.10 sector_frequency* in 0.10

crz_loop_acq_fit_syn_FLIST := syn/wrappers/crz_loop_acq_fit_syn.f
crz_loop_acq_fit_syn_ABC_AREA := 1
crz_loop_acq_fit_syn_PARAMS := LANES 8
crz_loop_acq_fit_syn_PORT_BUDGETS := stage_d_* in 0.10 first_phase* in 0.10 \
	first_index* in 0.10 index_last* in 0.10 fit_end* in 0.10 verdict_index* in 0.10 \
	sector_frequency* in 0.10

crz_loop_acq_gain_syn_FLIST := syn/wrappers/crz_loop_acq_gain_syn.f
crz_loop_acq_gain_syn_ABC_AREA := 1
crz_loop_acq_gain_syn_PARAMS := LANES 8
crz_loop_acq_gain_syn_PORT_BUDGETS := gain_value* out 0.24

crz_loop_acq_refit_syn_FLIST := syn/wrappers/crz_loop_acq_refit_syn.f
crz_loop_acq_refit_syn_ABC_AREA := 1
crz_loop_acq_refit_syn_PARAMS := LANES 8
crz_loop_acq_refit_syn_PORT_BUDGETS := next_data* in 0.10 stage_d_* in 0.10 first_phase* in 0.10 \
	first_index* in 0.10 index_last* in 0.10 fit_end* in 0.10 sector_frequency* in 0.10

crz_timing_loop_syn_FLIST := syn/wrappers/crz_timing_loop_syn.f
crz_timing_loop_syn_PARAMS := LANES 8

crz_gain_loop_syn_FLIST := syn/wrappers/crz_gain_loop_syn.f

# Datapath, format, output and write pieces. Each wrapper brings out the zone fields that its unit
# reads and ties the others to 0.
PNR_PIECES += crz_gate_syn crz_status_merge_syn crz_loop_error_syn crz_frontend_syn \
	crz_frontend_syn_4 crz_read_output_syn crz_write_path_syn
SYNTH_PIECES += crz_format_syn crz_format_syn_4 crz_equalizer_syn

# The gate and the status merge have a few hundred cells each, so each gets a small square die in
# place of a utilization, with room for its pins (199 in the merge)
crz_gate_syn_FLIST := syn/wrappers/crz_gate_syn.f
crz_gate_syn_DIE_SIZE := 30
crz_status_merge_syn_FLIST := syn/wrappers/crz_status_merge_syn.f
crz_status_merge_syn_DIE_SIZE := 30

crz_loop_error_syn_FLIST := syn/wrappers/crz_loop_error_syn.f
crz_loop_error_syn_PARAMS := LANES 8

# The 4-lane front end is a piece of its own, because its pipeline is six clocks deeper (15
# against 9) and its defect detector keeps more clocks of history
crz_frontend_syn_FLIST := syn/wrappers/crz_frontend_syn.f
crz_frontend_syn_PARAMS := LANES 8
crz_frontend_syn_4_TOP := crz_frontend_syn
crz_frontend_syn_4_FLIST := syn/wrappers/crz_frontend_syn.f
crz_frontend_syn_4_PARAMS := LANES 4

# The two output buffers take two thirds of the read output's area, as the four zone-table macros
# do in the register block, so it gets the register block's utilization
crz_read_output_syn_FLIST := syn/wrappers/crz_read_output_syn.f
crz_read_output_syn_MACROS := fakeram7_256x256
crz_read_output_syn_UTILIZATION := 30

# The write path's code and row RAMs take about half of its area
crz_write_path_syn_FLIST := syn/wrappers/crz_write_path_syn.f
crz_write_path_syn_MACROS := fakeram7_256x34 fakeregfile_32x46
crz_write_path_syn_PARAMS := LANES 8
crz_write_path_syn_UTILIZATION := 30

# The format unit has 55,583 cells at 8 lanes and no macro, because the frame ring (44 words of
# 72 bits) is below the 4,096-bit macro threshold of crz_ram_1r1w and maps to 17,530 cells of
# flops and read multiplexer. It is synthesized whole and laid out in three pieces.
crz_format_syn_FLIST := syn/wrappers/crz_format_syn.f
crz_format_syn_PARAMS := LANES 8

# Format pieces at 8 lanes. The whole unit synthesized to 13,243 cells of its own logic, 1,412 in
# the preamble detector, 7,373 in the sync correlators, 23,029 in the frame delay line with its
# ring and 10,525 in the erasure range builder. The top piece keeps the unit's own logic with the
# preamble and sync sub-units, because the sync hits reach the framing decision in the same clock,
# and stubs the frame and erase sub-units (_STUBS, instance paths below the wrapper).
# Every output of the frame and erase sub-units is a flop, and every input is a flop of the unit
# or the unit's chan_rst, so no port path between the pieces is combinational and the 30 % budget
# holds on every port.
PNR_PIECES += crz_format_top_syn crz_format_frame_syn crz_format_erase_syn

crz_format_top_syn_TOP := crz_format_syn
crz_format_top_syn_FLIST := syn/wrappers/crz_format_syn.f
crz_format_top_syn_PARAMS := LANES 8
crz_format_top_syn_STUBS := u_format.u_frame u_format.u_erase

crz_format_frame_syn_FLIST := syn/wrappers/crz_format_frame_syn.f
crz_format_frame_syn_PARAMS := LANES 8

crz_format_erase_syn_FLIST := syn/wrappers/crz_format_erase_syn.f
crz_format_erase_syn_PARAMS := LANES 8

# The 4-lane format unit is synthesized apart, because its frame ring is 80 words deep. It has
# 45,352 cells, 15,890 of them in the ring, and is laid out in three pieces of its own.
crz_format_syn_4_TOP := crz_format_syn
crz_format_syn_4_FLIST := syn/wrappers/crz_format_syn.f
crz_format_syn_4_PARAMS := LANES 4

# Format pieces at 4 lanes, split as at 8 lanes. The whole unit synthesized to 11,970 cells of its
# own logic, 831 in the preamble detector, 4,267 in the sync correlators, 21,810 in the frame
# delay line with its 80-word ring and 6,473 in the erasure range builder. The 8-lane wrappers
# take LANES 4, which sets the ring depth as the unit does. The port paths between the pieces
# are registered at 4 lanes too, so the 30 % budget holds on every port.
PNR_PIECES += crz_format_top4_syn crz_format_frame4_syn crz_format_erase4_syn

crz_format_top4_syn_TOP := crz_format_syn
crz_format_top4_syn_FLIST := syn/wrappers/crz_format_syn.f
crz_format_top4_syn_PARAMS := LANES 4
crz_format_top4_syn_STUBS := u_format.u_frame u_format.u_erase

crz_format_frame4_syn_TOP := crz_format_frame_syn
crz_format_frame4_syn_FLIST := syn/wrappers/crz_format_frame_syn.f
crz_format_frame4_syn_PARAMS := LANES 4

crz_format_erase4_syn_TOP := crz_format_erase_syn
crz_format_erase4_syn_FLIST := syn/wrappers/crz_format_erase_syn.f
crz_format_erase4_syn_PARAMS := LANES 4

# The equalizer is synthesized at 5 lanes, the fewest at which the LMS still sums one full group
# of four lanes and then adds two groups, as at 8 lanes. It has 173,234 cells there, 106,400 of
# them in the LMS, whose projection does not depend on the lane count, so it is not laid out
# until the LMS is split into sub-units. It is mapped with the area script, as in the unit runs.
crz_equalizer_syn_FLIST := syn/wrappers/crz_equalizer_syn.f
crz_equalizer_syn_PARAMS := LANES 5
crz_equalizer_syn_ABC_AREA := 1

# Gate-level testbenches of these pieces. Every 8-lane manager test runs on each manager netlist,
# with the rest of the manager in RTL. A piece with _STITCH gets its adapter and file list written
# from its wrapper when the tests are built (syn/gls/stitch_units.py --piece).
MGR_UNIT_TESTS := $(addprefix dv/unit/mgr_,basic cap_zero deadline edf expire order overrun \
	replay reset retain status_lost stopped)

crz_mgr_slots_syn_GLS_TB := crz_gls_mgr_slots_tb.sv
crz_mgr_slots_syn_UNIT_TESTS := $(MGR_UNIT_TESTS)
crz_mgr_slots_syn_UNIT_RTL := rtl/manager/manager.f
crz_mgr_slots_syn_STITCH := 1

crz_mgr_sched_syn_GLS_TB := crz_gls_mgr_sched_tb.sv
crz_mgr_sched_syn_UNIT_TESTS := $(MGR_UNIT_TESTS)
crz_mgr_sched_syn_UNIT_RTL := rtl/manager/manager.f
crz_mgr_sched_syn_STITCH := 1

crz_mgr_erase_syn_GLS_TB := crz_gls_mgr_erase_tb.sv
crz_mgr_erase_syn_UNIT_TESTS := $(MGR_UNIT_TESTS)
crz_mgr_erase_syn_UNIT_RTL := rtl/manager/manager.f
crz_mgr_erase_syn_STITCH := 1

crz_mgr_llr_write_syn_GLS_TB := crz_gls_mgr_llr_write_tb.sv
crz_mgr_llr_write_syn_UNIT_TESTS := $(MGR_UNIT_TESTS)
crz_mgr_llr_write_syn_UNIT_RTL := rtl/manager/manager.f
crz_mgr_llr_write_syn_STITCH := 1

# The one-slot buffer fits no manager test, so only its Icarus testbench runs
crz_mgr_llr_buffer_syn_GLS_TB := crz_gls_mgr_llr_buffer_tb.sv
crz_mgr_llr_buffer_syn_GLS_DEFINES := -D GLS_SLOTS=1
crz_mgr_llr_buffer_syn_GLS_MODELS := rtl/ram/sim/fakeram7_64x28.sv rtl/ram/sim/fakeram7_256x256.sv

# The reduced decoder test runs on the decoder netlist with the testbench's probes of internal
# signals turned off. The reset check starts every flop from X in Icarus.
crz_ldpc_decoder_syn_UNIT_TESTS := dv/unit/ldpc_decoder_z8
crz_ldpc_decoder_syn_UNIT_RTL := rtl/ldpc/ldpc.f
crz_ldpc_decoder_syn_UNIT_FLAGS := +define+CRZ_GLS_NETLIST
crz_ldpc_decoder_syn_STITCH := 1
crz_ldpc_decoder_syn_XSTART_OUTPUTS := job_req_ready job_done_valid llr_rd_en hd_valid ext_valid

# The reduced manager tests run on the manager netlist behind the manager's own ports, and the
# reset check starts every flop from X in Icarus
crz_sector_manager_syn_UNIT_TESTS := $(addprefix dv/unit/mgr_,basic_z8 deadline_z8 replay_z8 \
	retain_z8)
crz_sector_manager_syn_UNIT_RTL := rtl/manager/manager.f
crz_sector_manager_syn_STITCH := 1
crz_sector_manager_syn_XSTART_OUTPUTS := fmt_alloc_ack fmt_alloc_ok replay_valid job_req_valid \
	job_stop job_stop_slots desc_valid retain_retained retain_busy retain_refused status_lost

# Stop here when syn/Makefile reads the table
ifndef PIECE_TABLE_ONLY

export PLATFORM = asap7
export DESIGN_NAME = $(or $($(BLOCK)_TOP),$(BLOCK))
export DESIGN_NICKNAME = $(BLOCK)
export VERILOG_FILES = $(shell python3 $(SYN_DIR)flist.py $(BLOCK_FLIST))
export VERILOG_DEFINES = -D SYNTHESIS
export SDC_FILE = $(SYN_DIR)constraint.sdc
ifneq ($($(BLOCK)_PARAMS),)
export VERILOG_TOP_PARAMS ?= $($(BLOCK)_PARAMS)
endif

export SYNTH_HDL_FRONTEND = slang
# Resource sharing is skipped, because its SAT search on the flattened core ran for 42 minutes
# and then ran out of memory
export SYNTH_ARGS = -noabc -noshare
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Size the die from the utilization, or square with a 1 um core margin when _DIE_SIZE is given
ifneq ($($(BLOCK)_DIE_SIZE),)
export DIE_AREA = 0 0 $($(BLOCK)_DIE_SIZE) $($(BLOCK)_DIE_SIZE)
export CORE_AREA = 1 1 $(shell expr $($(BLOCK)_DIE_SIZE) - 1) $(shell expr $($(BLOCK)_DIE_SIZE) - 1)
else
export CORE_UTILIZATION = $(or $($(BLOCK)_UTILIZATION),40)
endif
export PLACE_DENSITY = $(or $($(BLOCK)_DENSITY),0.60)
ifneq ($($(BLOCK)_ABC_AREA),)
export ABC_AREA = $($(BLOCK)_ABC_AREA)
endif
export SKIP_LAST_GASP = $(if $($(BLOCK)_LAST_GASP),0,1)
ifneq ($($(BLOCK)_SETUP_MARGIN),)
export SETUP_SLACK_MARGIN = $($(BLOCK)_SETUP_MARGIN)
endif

# Time the ports against the piece's own clock tree once it is built (syn/constraint.sdc), and
# lift the buffer cap of timing repair for a piece that sets _UNCAPPED_REPAIR
export PRE_CTS_TCL = $(SYN_DIR)port_latency.tcl
export PORT_DELAYS_TCL = $(SYN_DIR)port_delays.tcl
ifneq ($($(BLOCK)_UNCAPPED_REPAIR),)
export UNCAPPED_REPAIR = 1
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)repair_buffers.tcl
endif

# Replace the sub-units that another piece holds by stubs (syn/unit_stub.tcl), and leave the
# stub cells out of the per-unit report
ifneq ($($(BLOCK)_STUBS),)
export PIECE_STUBS = $($(BLOCK)_STUBS)
export UNIT_PART_STUBS = $($(BLOCK)_STUBS)
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)unit_stub.tcl
endif

# Port budgets of a piece whose port paths cross a unit boundary combinationally
ifneq ($($(BLOCK)_PORT_BUDGETS),)
export PORT_BUDGETS = $($(BLOCK)_PORT_BUDGETS)
endif

# Constant tables (modulation counts, code tables) become ROMs of up to 32 kbit that map to
# logic. Every RAM above 4,096 bits sits behind a wrapper that picks a macro.
export SYNTH_MEMORY_MAX_BITS = 32768

# The flattened full design ran out of the machine's 24 GB in technology mapping, so each
# build is synthesized hierarchically: a module is mapped once however often it is placed,
# and every unit above the keep size stays a module of its own
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000

endif
