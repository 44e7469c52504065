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
# the spread-out core that routed the FDTS
crz_sd_acs_syn_FLIST := syn/wrappers/crz_sd_acs_syn.f
crz_sd_acs_syn_UTILIZATION := 25
crz_sd_acs_syn_DENSITY := 0.45

# The FDTS stopped twice in detailed routing at about 6,000 violations with 40 % utilization and
# 0.60 density. Its plane tests fan every product out to many compares, so the cells are spread.
crz_fdts_syn_FLIST := syn/wrappers/crz_fdts_syn.f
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

# Soft-detector SOVA and the loops. The SOVA has no lane parameter, and the acquisition
# estimator keeps most of its cells at 4 lanes, so neither can be reduced in replication. They are
# synthesized and checked at gate level here and stay out of PNR_PIECES while they are larger
# than a piece can be.
PNR_PIECES += crz_timing_loop_syn crz_gain_loop_syn
SYNTH_PIECES += crz_sd_sova_syn crz_loop_acq_syn

# The SOVA and the estimator are mapped with the flow's area script, as in the unit runs, because
# mapping the estimator with the speed script had not finished after 12 minutes
crz_sd_sova_syn_FLIST := syn/wrappers/crz_sd_sova_syn.f
crz_sd_sova_syn_ABC_AREA := 1

crz_loop_acq_syn_FLIST := syn/wrappers/crz_loop_acq_syn.f
crz_loop_acq_syn_ABC_AREA := 1
crz_loop_acq_syn_PARAMS := LANES 8

crz_timing_loop_syn_FLIST := syn/wrappers/crz_timing_loop_syn.f
crz_timing_loop_syn_PARAMS := LANES 8

crz_gain_loop_syn_FLIST := syn/wrappers/crz_gain_loop_syn.f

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
crz_ldpc_decoder_syn_XSTART_CHECK := job_req_ready job_done_valid llr_rd_en hd_valid ext_valid

# The reduced manager tests run on the manager netlist behind the manager's own ports, and the
# reset check starts every flop from X in Icarus
crz_sector_manager_syn_UNIT_TESTS := $(addprefix dv/unit/mgr_,basic_z8 deadline_z8 replay_z8 \
	retain_z8)
crz_sector_manager_syn_UNIT_RTL := rtl/manager/manager.f
crz_sector_manager_syn_STITCH := 1
crz_sector_manager_syn_XSTART_CHECK := fmt_alloc_ack fmt_alloc_ok replay_valid job_req_valid \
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
export SKIP_LAST_GASP = 1

# Time the ports against the piece's own clock tree once it is built (syn/constraint.sdc), and
# lift the buffer cap of timing repair for a piece that sets _UNCAPPED_REPAIR
export PRE_CTS_TCL = $(SYN_DIR)port_latency.tcl
ifneq ($($(BLOCK)_UNCAPPED_REPAIR),)
export UNCAPPED_REPAIR = 1
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)repair_buffers.tcl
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
