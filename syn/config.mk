export PLATFORM = asap7

FF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
FF_RTL ?= $(FF_ROOT)/rtl
FF_FLIST ?= rtl/ff_cell_search.f
FF_TOP ?= ff_cell_search

# sources from the shipped file list, without the macro simulation models
FF_FLIST_PATH := $(if $(filter /%,$(FF_FLIST)),$(FF_FLIST),$(FF_ROOT)/$(FF_FLIST))
FF_FLIST_WORDS := $(shell cat $(FF_FLIST_PATH))
FF_FLIST_SOURCES := $(filter-out rtl/macros/%,$(filter %.sv %.v,$(FF_FLIST_WORDS)))
FF_FLIST_DEFINES := $(patsubst +define+%,-D %,$(filter +define+%,$(FF_FLIST_WORDS)))
FF_TOP_SOURCE := $(FF_RTL)/$(FF_TOP).sv

export DESIGN_NAME = $(FF_TOP)
export DESIGN_NICKNAME = $(FF_TOP)
export VERILOG_FILES = $(sort $(addprefix $(FF_RTL)/,$(notdir $(FF_FLIST_SOURCES))) $(FF_TOP_SOURCE))
export SDC_FILE = $(FF_ROOT)/syn/constraint.sdc

# The flow reads the mapping target from the constraints and passes it to ABC,
# which wants whole picoseconds, so the 2,712.674 ps period is rounded down.
export ABC_CLOCK_PERIOD_IN_PS = 2712

# A unit missing from the file list is found by module name in rtl/. The macro
# folder is not searched, so the Liberty views stand in for the macros.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = -y $(FF_RTL) --libext .sv
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(FF_ROOT)/syn/canonicalize.tcl
export VERILOG_DEFINES = -D FF_ASAP7 $(FF_FLIST_DEFINES)

# Parameter overrides of the top, as name and value pairs (Cfg 3). Only the
# layout entries of the large units set them.
FF_PARAMS ?=
export VERILOG_TOP_PARAMS = $(FF_PARAMS)

# every macro the RAM wrappers can pick
FF_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_128x64 fakeram7_256x32 \
  fakeram7_256x34 fakeram_256x128 fakeram_256x64 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(FF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# An empty adder map leaves extracted full adders to the generic mapping
# instead of the platform's half-size adder cells.
export ADDER_MAP_FILE :=

# floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Lift the resizer's cap on hold buffers in the two repairs after clock tree
# synthesis and widen the legalization range behind them (see the file for the
# reasons). Synthesis does not read it.
export PRE_CTS_TCL = $(FF_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(FF_ROOT)/syn/pnr_repair.tcl
