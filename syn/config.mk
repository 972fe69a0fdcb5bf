SYN_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# DESIGN
# syn/pnr.mk passes the run (PNR_RUN), its top module (DESIGN_NAME) and its
# synthesized netlist, which the flow takes as it is.
PNR_RUN ?= fetch
export DESIGN_NAME ?= dgs_$(PNR_RUN)
export DESIGN_NICKNAME = dgs_$(PNR_RUN)
export PLATFORM = asap7

# The build folder is that of the make call that runs the flow (BUILD_DIR),
# relative to the top of the tree unless it is absolute
BUILD_DIR ?= build
PNR_BUILD_DIR = $(if $(filter /%,$(BUILD_DIR)),$(BUILD_DIR),$(SYN_HOME)/../$(BUILD_DIR))
export SYNTH_NETLIST_FILES ?= $(abspath $(PNR_BUILD_DIR)/syn/$(PNR_RUN)/netlist.v)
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
PNR_SETTINGS_raster_row     := 45 0.60 2 2
PNR_SETTINGS_raster_row64   := 45 0.60 2 2
PNR_SETTINGS_raster64       := 40 0.60 5 2
PNR_SETTINGS_raster         := 40 0.60 5 2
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
# Projection missed hold at BC by 3.8 ps at commit be5865e without a margin
PNR_HOLD_MARGIN_project     := 10
# Without a margin the array missed hold at BC by 20.7 ps at the row inputs,
# from the feeds' last registers. The clock tree brings the clock pins of
# rows 0, 7 and 15 about 600 ps ahead of their feeds at WC and 330 ps at BC,
# where the row's model asks 688 and 429 ps of hold at these inputs, so with
# this margin and 5 ps after routing the repair adds 101,542 hold buffers
# (make pnr-raster, commit 9e35925; 74,496 on the RTL of commit 520d556).
PNR_HOLD_MARGIN_raster      := 15
export HOLD_SLACK_MARGIN = $(or $(PNR_HOLD_MARGIN_$(PNR_RUN)),0)

# Hold repair on the routed design, with a margin in picoseconds, for the runs
# that set one. It mends what detailed routing takes back at the macro pins.
PNR_ROUTE_HOLD_MARGIN_tile_writer := 2
PNR_ROUTE_HOLD_MARGIN_sorter      := 2
PNR_ROUTE_HOLD_MARGIN_binner      := 2
PNR_ROUTE_HOLD_MARGIN_mem_port    := 2
PNR_ROUTE_HOLD_MARGIN_raster      := 5
ifneq ($(PNR_ROUTE_HOLD_MARGIN_$(PNR_RUN)),)
export ROUTE_HOLD_MARGIN = $(PNR_ROUTE_HOLD_MARGIN_$(PNR_RUN))
export POST_DETAIL_ROUTE_TCL = $(SYN_HOME)/../tools/route_repair.tcl
endif

# Every run counts its port delays from the clock at one of its own
# registers once the clock tree is built (syn/dgs_top.sdc). Counted from the
# ideal edge, the binner missed setup at its memory-port outputs by the
# tree's latency and took 154,316 hold buffers, and splat fetch and the
# memory port took 43,081 and 30,451 at inputs whose registers sit behind
# the tree. In the array around its lanes the tree reaches its registers 1.3
# to 1.7 ns after the edge. The 1,024-entry sorter missed setup by 21.6 ps
# from band_i, through the hold buffers that the port's minimum delay had
# asked. PNR_IO_TREE_<run> := 0 takes a run back to the ideal edge.
PNR_IO_TREE ?= 1
export IO_TREE_REFERENCE = $(or $(PNR_IO_TREE_$(PNR_RUN)),$(PNR_IO_TREE))

# Every layout run times its reset input as the synchronizer's output, with
# recovery and removal at each asynchronously reset register (syn/dgs_top.sdc).
# The net has no buffer tree until the repair after global placement, so the
# floorplan's repair sees its recovery paths far late (by 9,581 ps in the
# control unit) and cannot mend them. With the timer's switch for these checks
# turned off in that step, its repair still reported them and the control
# unit's layout came out the same, so every step keeps them on.
export UNIT_RESET_TIMED = 1

# LANE OF THE 64-LANE BUILD
# It routes up to M6, as it did when the 64-lane array placed lanes as its
# macros.
ifeq ($(PNR_RUN),raster_lane64)
export MAX_ROUTING_LAYER = M6
endif

# LANE ROW
# The row is a strip of 16 lanes side by side, one lane high, and routes up
# to M6 so that the array's grid can reach its M6 supply straps from M7. Its
# drain chain crosses the long edges and the shell's ports sit on the left
# short edge (syn/row_pins.tcl). PNR_CHAIN_PORTS pairs each chain input with
# the output that the row above takes as that input.
ifneq ($(filter $(PNR_RUN),raster_row raster_row64),)
export CORE_ASPECT_RATIO = 0.0625
export MAX_ROUTING_LAYER = M6
export IO_CONSTRAINTS = $(SYN_HOME)/row_pins.tcl
export PNR_CHAIN_PORTS ?= trans_chain_i:trans_chain_o sum_chain_i:sum_chain_o
# Stretches of the chain edges, one per lane or one for all. With one for
# all the lanes mix, and the array's output buffer, which gathers each lane's
# bits from up to 830 um of the edge, did not route. With one per lane the
# array routes, and the row's input registers and slot control, which drive
# all 16 lanes from near the left edge, missed setup at WC by 193.8 and
# 256.3 ps to the far lanes until every lane input took a register of its
# own in the lane. doc/timing.rst gives the runs.
export PNR_ROW_LANES ?= 16
export ROW_PORTS_NEAR = 1
endif

# ARRAY OF ROWS
# The array runs place the row run's abstract as a macro (PNR_BLOCK_RESULTS,
# from syn/pnr.mk), timed by the row run's own model of each corner. The die
# is sized in syn/array_die.tcl, which also gives the setup a region of its
# own, and the rows are stacked by syn/array_stack.tcl, with the grid of
# tools/pdn_array.tcl. Clock tree synthesis balances the rows' clock pins
# against the clock tree paths of the row's models (664 to 795 ps at WC)
# without an option, so CTS_ARGS stays unset.
ifneq ($(filter $(PNR_RUN),raster raster64),)
export PNR_ARRAY_MACRO = dgs_raster_row
export PNR_SETUP_INSTANCE = u_setup
export PNR_ROW_GAP = 10
export PNR_BAND_ROOM = 20
export PNR_ARRAY_MARGIN = 2
export PRE_FLOORPLAN_TCL = $(SYN_HOME)/array_die.tcl
export MACRO_PLACEMENT_TCL = $(SYN_HOME)/array_stack.tcl
export PDN_TCL = $(SYN_HOME)/../tools/pdn_array.tcl
export IO_CONSTRAINTS = $(SYN_HOME)/array_pins.tcl
# Stretch of the left edge for the splat ports, in micrometres, the pixel
# data bits of pix_o below the tile and row fields, and the reset pin's
# height as a share of the core's. From the middle of the left edge the far
# end of the output buffer missed recovery at WC by 224.3 ps; at 0.97 the
# row resets at the bottom missed by 85.4 ps and the output buffer had
# 478.0 ps to spare.
export PNR_SPLAT_PINS_SPAN = 120
export PNR_PIX_DATA_BITS = 2560
export PNR_RESET_PIN_HEIGHT = 0.82
# Timing-driven global placement of the array around 64 lanes did not
# settle: from its first timing round on, each round sent the overflow back
# up from about 0.16 to 0.26, and after 800 iterations it had not reached
# its target, so that array's timing is repaired after placement. The
# default array places by timing: without it, its placement put the gates of
# the rows' done flags and of the pixel port's ready far from their pins and
# loads, and missed setup at WC by up to 882.5 ps.
ifeq ($(PNR_RUN),raster64)
export GPL_TIMING_DRIVEN = 0
endif
export ADDITIONAL_LEFS += $(PNR_BLOCK_RESULTS)/$(PNR_ARRAY_MACRO).lef
export ADDITIONAL_GDS = $(PNR_BLOCK_RESULTS)/6_final.gds
export WC_LIB_FILES += $(PNR_BLOCK_RESULTS)/$(PNR_ARRAY_MACRO)_WC.lib
export BC_LIB_FILES += $(PNR_BLOCK_RESULTS)/$(PNR_ARRAY_MACRO)_BC.lib
# No port on the edges that the rows take
PNR_PINS_EXCLUDE := -exclude right:* -exclude bottom:*
endif

# FLOW
export TNS_END_PERCENT = 100

# Unit ports outnumber the pin slots of a small die at every second track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks $(PNR_PINS_EXCLUDE)

# Macro pins between the tracks of the layer above, clear of the supply straps
export POST_MACRO_PLACE_TCL = $(SYN_HOME)/macro_snap.tcl

# Per-corner slack, unrouted nets and size of the routed design
export POST_FINAL_REPORT_TCL = $(SYN_HOME)/sta.tcl
