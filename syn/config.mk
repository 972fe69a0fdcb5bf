SYN_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# DESIGN
# syn/pnr.mk passes the run (PNR_RUN), its top module (DESIGN_NAME) and its
# synthesized netlist, which the flow takes as it is.
PNR_RUN ?= fetch
export DESIGN_NAME ?= dgs_$(PNR_RUN)
export DESIGN_NICKNAME = dgs_$(PNR_RUN)
export PLATFORM = asap7

export SYNTH_NETLIST_FILES ?= $(abspath $(SYN_HOME)/../build/syn/$(PNR_RUN)/netlist.v)
export VERILOG_FILES ?= $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_HOME)/dgs_top.sdc

# CORNERS
# The RAM macros have one corner, so both corners read the same macro files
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
export GDS_ALLOW_EMPTY = fake.*

# RUNS
# Utilization in percent, placement density, and the macro halo left and
# right and above and below in micrometres. The register-file pins lie along
# a left or right edge, and a wider halo there leaves their wires a channel.
PNR_SETTINGS_fp32_add       := 40 0.60 2 2
PNR_SETTINGS_sorter_merger  := 40 0.60 2 2
PNR_SETTINGS_fetch          := 40 0.60 2 2
PNR_SETTINGS_ctrl           := 35 0.60 2 2
PNR_SETTINGS_mem_port       := 35 0.60 5 2
PNR_SETTINGS_splat_fetch    := 30 0.60 5 2
PNR_SETTINGS_tile_writer    := 35 0.60 2 2
PNR_SETTINGS_raster_lane    := 40 0.60 2 2
PNR_SETTINGS_raster_lane64  := 40 0.60 2 2
PNR_SETTINGS_raster64       := 45 0.60 10 10
PNR_SETTINGS_sh             := 35 0.60 2 2
PNR_SETTINGS_project        := 35 0.60 5 2
PNR_SETTINGS_sorter1024     := 35 0.60 5 2
PNR_SETTINGS_sorter         := 35 0.60 5 2
PNR_SETTINGS_binner_cover   := 35 0.60 2 2
PNR_SETTINGS_binner         := 35 0.60 5 2

PNR_SETTINGS = $(or $(PNR_SETTINGS_$(PNR_RUN)),$(error no layout settings for run $(PNR_RUN)))
export CORE_UTILIZATION = $(word 1,$(PNR_SETTINGS))
export PLACE_DENSITY = $(word 2,$(PNR_SETTINGS))
export MACRO_PLACE_HALO = $(word 3,$(PNR_SETTINGS)) $(word 4,$(PNR_SETTINGS))

# Hold repair margin in picoseconds, 0 unless a run sets one. The router takes
# back some of the hold that the repair after global routing leaves at RAM
# macro write data inputs, which are driven from the wrapper's write register.
# It took up to 5.3 ps in splat fetch, 6.6 ps in the tile writer and 10.8 ps
# in the sorter, so these runs repair to about twice that. With its margin of
# 15 ps the tile writer still lost 17 ps at one pin and misses by 2.3 ps.
# The memory port, laid out without a margin, missed by 11.9 ps at a
# reorder buffer macro's write data pin.
PNR_HOLD_MARGIN_splat_fetch := 10
PNR_HOLD_MARGIN_mem_port    := 20
PNR_HOLD_MARGIN_sorter1024  := 20
PNR_HOLD_MARGIN_sorter      := 20
PNR_HOLD_MARGIN_tile_writer := 15
export HOLD_SLACK_MARGIN = $(or $(PNR_HOLD_MARGIN_$(PNR_RUN)),0)

# Hold repair on the routed design, with a margin in picoseconds, for the runs
# that set one. It mends what detailed routing takes back at the macro pins.
PNR_ROUTE_HOLD_MARGIN_tile_writer := 2
PNR_ROUTE_HOLD_MARGIN_sorter      := 2
PNR_ROUTE_HOLD_MARGIN_binner      := 2
PNR_ROUTE_HOLD_MARGIN_mem_port    := 2
ifneq ($(PNR_ROUTE_HOLD_MARGIN_$(PNR_RUN)),)
export ROUTE_HOLD_MARGIN = $(PNR_ROUTE_HOLD_MARGIN_$(PNR_RUN))
export POST_DETAIL_ROUTE_TCL = $(SYN_HOME)/../tools/route_repair.tcl
endif

# Port delays counted from the clock at one of the run's own registers once
# the clock tree is built (syn/dgs_top.sdc), for the runs that set it. The
# first binner run, with delays from the ideal edge, missed setup at its
# memory-port outputs by the tree's latency and took 154,316 hold buffers.
# In the array around its lanes the tree reaches its registers 1.3 to 1.7 ns
# after the edge. The 1,024-entry sorter missed setup by 21.6 ps from
# band_i, through the hold buffers that the port's minimum delay had asked.
PNR_IO_TREE_binner := 1
PNR_IO_TREE_raster64 := 1
PNR_IO_TREE_sorter1024 := 1
export IO_TREE_REFERENCE = $(or $(PNR_IO_TREE_$(PNR_RUN)),0)

# LANE MACROS
# The array run places the lane's abstract as a macro, timed by the lane
# run's own model of each corner. The lane of that build routes up to M6, so
# that the array's power grid can reach the lane's M6 supply straps from M7.
ifeq ($(PNR_RUN),raster_lane64)
export MAX_ROUTING_LAYER = M6
endif
ifeq ($(PNR_RUN),raster64)
export PDN_TCL = $(SYN_HOME)/../tools/pdn_array.tcl
# Timing-driven global placement of the array did not settle: from its
# first timing round on, each round sent the overflow back up from about 0.16
# to 0.26, with the unbuffered broadcast nets at -3 to -14 ns, and after 800
# iterations it had not reached its target. Timing is repaired after it.
export GPL_TIMING_DRIVEN = 0
# With halos of 2 um the lanes stood 4 um apart, and the routability rounds
# of global placement put the most crowded 1% of the routing at 3.4 times
# its capacity or more. The settings line gives the lanes 10 um on every
# side and the core 45% utilization.
export ADDITIONAL_LEFS += $(PNR_LANE_RESULTS)/dgs_raster_lane.lef
export ADDITIONAL_GDS = $(PNR_LANE_RESULTS)/6_final.gds
export WC_LIB_FILES += $(PNR_LANE_RESULTS)/dgs_raster_lane_WC.lib
export BC_LIB_FILES += $(PNR_LANE_RESULTS)/dgs_raster_lane_BC.lib
endif

# FLOW
export TNS_END_PERCENT = 100

# Unit ports outnumber the pin slots of a small die at every second track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Macro pins between the tracks of the layer above, clear of the supply straps
export POST_MACRO_PLACE_TCL = $(SYN_HOME)/macro_snap.tcl

# Per-corner slack, unrouted nets and size of the routed design
export POST_FINAL_REPORT_TCL = $(SYN_HOME)/sta.tcl
