SYN_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_HOME := $(abspath $(SYN_HOME)/..)

# DESIGN
# SYN_UNIT names a run of syn/syn.mk, whose netlist is taken as synthesized,
# and DESIGN_NAME its top module.
SYN_UNIT ?= top
export DESIGN_NAME ?= dgs_top
export DESIGN_NICKNAME ?= dgs_$(SYN_UNIT)
export PLATFORM = asap7

export SYNTH_NETLIST_FILES ?= $(REPO_HOME)/build/syn/$(SYN_UNIT)/netlist.v
export VERILOG_FILES ?= $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_HOME)/dgs_top.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# RAM macros of the platform that the wrappers instantiate
RAM_MACROS ?= fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
  fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100
