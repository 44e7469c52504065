# OpenROAD flow configuration shared by every block

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = $(BLOCK)
export DESIGN_NICKNAME = $(BLOCK)
export VERILOG_FILES = $(shell python3 $(SYN_DIR)flist.py $(BLOCK_FLIST))
export VERILOG_DEFINES = -D SYNTHESIS
export SDC_FILE = $(SYN_DIR)constraint.sdc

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

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export SKIP_LAST_GASP = 1

# Constant tables (modulation counts, code tables) become ROMs of up to 32 kbit that map to
# logic. Every RAM above 4,096 bits sits behind a wrapper that picks a macro.
export SYNTH_MEMORY_MAX_BITS = 32768

# The flattened full design ran out of the machine's 24 GB in technology mapping, so each
# build is synthesized hierarchically: a module is mapped once however often it is placed,
# and every unit above the keep size stays a module of its own
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000
