# Boneset-QEC on ASAP7 with the OpenROAD flow scripts
BSQ_HOME := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))..)

# Build (default, no_predecode, no_erasure or no_stats) and top module. A unit
# as the top keeps the default parameters of its build.
BSQ_BUILD ?= default
BSQ_TOP ?= bsq_decoder

export PLATFORM = asap7
export DESIGN_NAME = $(BSQ_TOP)
export DESIGN_NICKNAME = boneset_qec

# RAM wrappers mapped onto the ASAP7 macros
export VERILOG_FILES = $(addprefix $(BSQ_HOME)/,$(shell grep -v '^[-+/]' $(BSQ_HOME)/rtl/bsq_files.f))
export VERILOG_DEFINES = -D BSQ_ASAP7_MACROS \
	$(patsubst +define+%,-D %,$(shell grep '^+define+' $(BSQ_HOME)/rtl/bsq_$(BSQ_BUILD).f))
export SDC_FILE = $(BSQ_HOME)/syn/constraint.sdc

# Synthesis keeps every module, so cells can be counted per unit
export SYNTH_HDL_FRONTEND = slang
# The growth pipeline's forwarding functions nest their loops deeper than
# slang's default unroll limit of 4000
export SYNTH_SLANG_ARGS = --unroll-limit=65536
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0
export ADDER_MAP_FILE :=

# Corners: setup at the slow corner, hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM macros
BSQ_MACROS = fakeram_256x64 fakeram_64x20 fakeram7_64x21 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(BSQ_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BSQ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export PRE_FLOORPLAN_TCL = $(BSQ_HOME)/syn/floorplan.tcl

# Hold repair aims 10 ps above zero, because detailed routing can take a few
# picoseconds off a path repaired on the global routes (a register-file
# address in the cluster table ended at -0.4 ps). Timing repair before clock
# tree synthesis and global routing may insert as many buffers as the design
# has instances (see syn/repair.tcl).
export HOLD_SLACK_MARGIN = 10
export PRE_CTS_TCL = $(BSQ_HOME)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BSQ_HOME)/syn/repair.tcl
