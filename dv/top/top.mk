TOP_BUILD := $(BUILD_DIR)/top
TOP_SO := $(TOP_BUILD)/libdgs_tb.so
TOP_MODEL_SRCS = $(shell grep -L 'int main' dv/model/*.cpp)
TOP_CXX_SRCS = dv/top/dpi.cpp dv/top/axi_mem.cpp $(TOP_MODEL_SRCS)
TOP_CXX_HDRS = dv/top/axi_mem.h $(wildcard dv/model/*.h) include/dgs_regs.h
TOP_CXXFLAGS := -O2 -std=c++17 -ffp-contract=off -Wall -Wextra

$(TOP_SO): $(TOP_CXX_SRCS) $(TOP_CXX_HDRS)
	mkdir -p $(TOP_BUILD)
	g++ $(TOP_CXXFLAGS) -fPIC -shared -Idv/top -Idv/model -Iinclude -o $@ $(TOP_CXX_SRCS)

$(TOP_BUILD)/axi_mem_test: dv/top/axi_mem_test.cpp dv/top/axi_mem.cpp dv/top/axi_mem.h
	mkdir -p $(TOP_BUILD)
	g++ $(TOP_CXXFLAGS) -Idv/top -o $@ dv/top/axi_mem_test.cpp dv/top/axi_mem.cpp

$(TOP_BUILD)/dpi_test: dv/top/dpi_test.cpp $(TOP_CXX_SRCS) $(TOP_CXX_HDRS)
	mkdir -p $(TOP_BUILD)
	g++ $(TOP_CXXFLAGS) -Idv/top -Idv/model -Iinclude -o $@ dv/top/dpi_test.cpp $(TOP_CXX_SRCS)

# $(call top_sim,SEED,PLUSARGS): the top-level testbench from a random start state
top_sim = $(call sim_run,dv/top/tb.f,tb_top,$(1),$(call sim_dpi_lib,$(TOP_SO)) $(call sim_random_init,$(1),dgs_top) $(2))

.PHONY: test-top-axi-mem test-top-dpi
test-top-axi-mem: $(TOP_BUILD)/axi_mem_test
	$(TOP_BUILD)/axi_mem_test

test-top-dpi: $(TOP_BUILD)/dpi_test
	$(TOP_BUILD)/dpi_test

# REGISTERS, RESET, QUEUE AND ERRORS
TOP_TESTS += test-top-axi-mem test-top-dpi test-top-regs test-top-reset test-top-queue-full test-top-param
TOP_TESTS += test-top-mem-error

test-top-regs: $(TOP_SO)
	$(call top_sim,1,+TEST=regs)

test-top-reset: $(TOP_SO)
	$(call top_sim,2,+TEST=reset)

test-top-queue-full: $(TOP_SO)
	$(call top_sim,3,+TEST=queue_full)

test-top-param: $(TOP_SO)
	$(call top_sim,4,+TEST=param)

test-top-mem-error: $(TOP_SO)
	$(call top_sim,5,+TEST=mem_error)

TOP_TESTS += test-top-memerr-clear test-top-dilation

test-top-memerr-clear: $(TOP_SO)
	$(call top_sim,46,+TEST=memerr_clear)

test-top-dilation: $(TOP_SO)
	$(call top_sim,47,+TEST=dilation)

# END TO END
TOP_TESTS += test-top-smoke test-top-fp32 test-top-fp32-sh0 test-top-fp16-out test-top-planes
TOP_TESTS += test-top-one-view test-top-one-view-unused test-top-nonfinite test-top-cull-planes
TOP_TESTS += test-top-keybuf test-top-queue test-top-random-mem

test-top-smoke: $(TOP_SO)
	$(call top_sim,1,+TEST=smoke)

test-top-fp32: $(TOP_SO)
	$(call top_sim,6,+TEST=scene +SCENE=fp32_records)

test-top-fp32-sh0: $(TOP_SO)
	$(call top_sim,7,+TEST=scene +SCENE=fp32_records +VARIANT=1)

test-top-fp16-out: $(TOP_SO)
	$(call top_sim,8,+TEST=scene +SCENE=fp16_out)

test-top-planes: $(TOP_SO)
	$(call top_sim,9,+TEST=scene +SCENE=planes)

test-top-one-view: $(TOP_SO)
	$(call top_sim,10,+TEST=scene +SCENE=one_view)

test-top-one-view-unused: $(TOP_SO)
	$(call top_sim,11,+TEST=scene +SCENE=one_view +VARIANT=1)

test-top-nonfinite: $(TOP_SO)
	$(call top_sim,12,+TEST=scene +SCENE=nonfinite)

test-top-cull-planes: $(TOP_SO)
	$(call top_sim,13,+TEST=scene +SCENE=cull_planes)

test-top-keybuf: $(TOP_SO)
	$(call top_sim,14,+TEST=scene +SCENE=keybuf_overflow)

test-top-queue: $(TOP_SO)
	$(call top_sim,15,+TEST=queue +SCENE=back_to_back)

test-top-random-mem: $(TOP_SO)
	$(call top_sim,16,+TEST=random_mem +SCENE=smoke)

# CORNER CASES
TOP_TESTS += test-top-equal-depths test-top-near-straddle test-top-needles test-top-needles-det
TOP_TESTS += test-top-fullscreen test-top-long-lists test-top-long-lists-short
TOP_TESTS += test-top-band-split test-top-band-cap test-top-band-keybuf
TOP_TESTS += test-top-term-merge test-top-term-merge-passes

test-top-equal-depths: $(TOP_SO)
	$(call top_sim,20,+TEST=scene +SCENE=equal_depths)

test-top-near-straddle: $(TOP_SO)
	$(call top_sim,21,+TEST=scene +SCENE=near_straddle)

test-top-needles: $(TOP_SO)
	$(call top_sim,22,+TEST=scene +SCENE=needles)

test-top-needles-det: $(TOP_SO)
	$(call top_sim,23,+TEST=scene +SCENE=needles +VARIANT=2)

test-top-fullscreen: $(TOP_SO)
	$(call top_sim,24,+TEST=scene +SCENE=fullscreen)

test-top-long-lists: $(TOP_SO)
	$(call top_sim,25,+TEST=scene +SCENE=long_lists)

test-top-long-lists-short: $(TOP_SO)
	$(call top_sim,26,+TEST=scene +SCENE=long_lists +VARIANT=1)

test-top-band-split: $(TOP_SO)
	$(call top_sim,27,+TEST=scene +SCENE=band_split)

test-top-band-cap: $(TOP_SO)
	$(call top_sim,28,+TEST=scene +SCENE=band_split +VARIANT=1)

test-top-band-keybuf: $(TOP_SO)
	$(call top_sim,29,+TEST=scene +SCENE=band_split +VARIANT=2)

test-top-term-merge: $(TOP_SO)
	$(call top_sim,30,+TEST=scene +SCENE=termination_merge)

test-top-term-merge-passes: $(TOP_SO)
	$(call top_sim,31,+TEST=scene +SCENE=termination_merge +VARIANT=1)

# OTHER BUILDS
TOP_TESTS += test-top-lanes64 test-top-lanes128 test-top-sort1024 test-top-sort2048 test-top-sh0
TOP_TESTS += test-top-sh0-param

test-top-lanes64: $(TOP_SO)
	$(call top_sim,40,+TEST=smoke +define+DGS_LANES=64)

test-top-lanes128: $(TOP_SO)
	$(call top_sim,41,+TEST=smoke +define+DGS_LANES=128)

test-top-sort1024: $(TOP_SO)
	$(call top_sim,42,+TEST=scene +SCENE=long_lists +VARIANT=1 +define+DGS_SORT_ENTRIES=1024)

test-top-sort2048: $(TOP_SO)
	$(call top_sim,43,+TEST=scene +SCENE=termination_merge +define+DGS_SORT_ENTRIES=2048)

test-top-sh0: $(TOP_SO)
	$(call top_sim,44,+TEST=scene +SCENE=fp32_records +VARIANT=1 +define+DGS_SH_DEGREE_MAX=0)

test-top-sh0-param: $(TOP_SO)
	$(call top_sim,45,+TEST=param +define+DGS_SH_DEGREE_MAX=0)

# BIT-IDENTICAL OUTPUT ACROSS LANE COUNTS AND BAND SPLITS
TOP_TESTS += test-top-lanes-identical test-top-bands-identical

test-top-lanes-identical: $(TOP_SO)
	$(call top_sim,1,+TEST=smoke +DUMP=$(TOP_BUILD)/smoke_lanes256.bin)
	$(call top_sim,40,+TEST=smoke +define+DGS_LANES=64 +DUMP=$(TOP_BUILD)/smoke_lanes64.bin)
	$(call top_sim,41,+TEST=smoke +define+DGS_LANES=128 +DUMP=$(TOP_BUILD)/smoke_lanes128.bin)
	cmp $(TOP_BUILD)/smoke_lanes256.bin $(TOP_BUILD)/smoke_lanes64.bin
	cmp $(TOP_BUILD)/smoke_lanes256.bin $(TOP_BUILD)/smoke_lanes128.bin

test-top-bands-identical: $(TOP_SO)
	$(call top_sim,27,+TEST=scene +SCENE=band_split +DUMP=$(TOP_BUILD)/bands0.bin)
	$(call top_sim,28,+TEST=scene +SCENE=band_split +VARIANT=1 +DUMP=$(TOP_BUILD)/bands1.bin)
	$(call top_sim,29,+TEST=scene +SCENE=band_split +VARIANT=2 +DUMP=$(TOP_BUILD)/bands2.bin)
	cmp $(TOP_BUILD)/bands0.bin $(TOP_BUILD)/bands1.bin
	cmp $(TOP_BUILD)/bands0.bin $(TOP_BUILD)/bands2.bin

# LONG LISTS
# exact_lists, spill_termination and read_ahead take the sort entries they are shaped for
# from VARIANT bits 1:0 (0 for 1,024, 2 for 4,096). Bit 2 adds a list that needs a spill pass,
# and bit 3 keeps one band of exact_lists.
SORT1024 := +define+DGS_SORT_ENTRIES=1024
SORT2048 := +define+DGS_SORT_ENTRIES=2048
TOP_TESTS += test-top-exact-lists test-top-exact-lists-pass test-top-exact-lists-default
TOP_TESTS += test-top-long-random-mem test-top-long-identical test-top-spill-term
TOP_TESTS += test-top-spill-term-passes test-top-spill-small test-top-spill-mem-error
TOP_TESTS += test-top-read-ahead test-top-read-ahead-default

test-top-exact-lists: $(TOP_SO)
	$(call top_sim,50,+TEST=scene +SCENE=exact_lists +VARIANT=0 $(SORT1024))

test-top-exact-lists-pass: $(TOP_SO)
	$(call top_sim,51,+TEST=scene +SCENE=exact_lists +VARIANT=4 $(SORT1024))

test-top-exact-lists-default: $(TOP_SO)
	$(call top_sim,52,+TEST=scene +SCENE=exact_lists +VARIANT=10)

test-top-long-random-mem: $(TOP_SO)
	$(call top_sim,53,+TEST=random_mem +SCENE=exact_lists +VARIANT=0 $(SORT1024))

test-top-long-identical: $(TOP_SO)
	$(call top_sim,54,+TEST=scene +SCENE=long_lists +DUMP=$(TOP_BUILD)/long4096.bin)
	$(call top_sim,55,+TEST=scene +SCENE=long_lists $(SORT2048) +DUMP=$(TOP_BUILD)/long2048.bin)
	$(call top_sim,56,+TEST=scene +SCENE=long_lists $(SORT1024) +DUMP=$(TOP_BUILD)/long1024.bin)
	cmp $(TOP_BUILD)/long4096.bin $(TOP_BUILD)/long2048.bin
	cmp $(TOP_BUILD)/long4096.bin $(TOP_BUILD)/long1024.bin

test-top-spill-term: $(TOP_SO)
	$(call top_sim,57,+TEST=random_mem +SCENE=spill_termination +VARIANT=0 $(SORT1024))

test-top-spill-term-passes: $(TOP_SO)
	$(call top_sim,58,+TEST=random_mem +SCENE=spill_termination +VARIANT=4 $(SORT1024))

test-top-spill-small: $(TOP_SO)
	$(call top_sim,59,+TEST=spill_small +SCENE=exact_lists +VARIANT=0 $(SORT1024))

test-top-spill-mem-error: $(TOP_SO)
	$(call top_sim,60,+TEST=spill_mem_error +SCENE=exact_lists +VARIANT=8 $(SORT1024))

test-top-read-ahead: $(TOP_SO)
	$(call top_sim,61,+TEST=random_mem +SCENE=read_ahead +VARIANT=0 $(SORT1024))

test-top-read-ahead-default: $(TOP_SO)
	$(call top_sim,62,+TEST=random_mem +SCENE=read_ahead +VARIANT=2)

# One 1440 x 1440 view with all 524,288 Gaussians in one tile, outside the test run
.PHONY: test-top-one-tile-all
test-top-one-tile-all: $(TOP_SO)
	$(call top_sim,63,+TEST=scene +SCENE=one_tile_all +PROGRESS=200000 $(SORT1024))

# MEASURED SCENE, the targets of the requirements
# A second job writes the depth and transmittance planes as well and reports the accept rate
# and job cycles beside those of the measured configuration.
TOP_TESTS += test-top-throughput
test-top-throughput: $(TOP_SO)
	$(call top_sim,1,+TEST=throughput +ALL_PLANES)

# The measured scene on two more seeds, outside the test run
.PHONY: test-top-throughput-seed2 test-top-throughput-seed3
test-top-throughput-seed2: $(TOP_SO)
	$(call top_sim,1,+TEST=throughput +SCENE_SEED=2)

test-top-throughput-seed3: $(TOP_SO)
	$(call top_sim,1,+TEST=throughput +SCENE_SEED=3)

# The 64-lane build takes four clocks per splat, so its figures are measured, not targets
.PHONY: test-top-throughput-lanes64
test-top-throughput-lanes64: $(TOP_SO)
	$(call top_sim,1,+TEST=throughput +define+DGS_LANES=64)

.PHONY: $(TOP_TESTS) test-prep
test-prep: $(TOP_SO)

# VERILATOR BUILD
# The same testbench in Verilator, for line and branch coverage. The blend lane is a
# hierarchical block of tb_hier.vlt.
TOP_VL_JOBS ?= $(CORES)
TOP_VL_THREADS ?= 2
TOP_VL_OPT ?= -O1
TOP_VL_CFLAGS = -std=c++17 -ffp-contract=off -I$(CURDIR)/dv/top -I$(CURDIR)/dv/model -I$(CURDIR)/include

# Warnings are printed and do not stop the build, because lint is a target of its own.
# The hierarchical blocks are verilated with the include folders of the file lists as given,
# relative to the build folder, so the folders are also named here by full path.
TOP_VL_INCDIRS = $(addprefix +incdir+$(CURDIR)/,rtl/common rtl/top dv/top)

# $(call top_verilate,NAME,OPTIONS,FILES): build the testbench in $(TOP_BUILD)/vl_NAME, with
# FILES read after the testbench's own
top_verilate = verilator --binary --timing --assert --hierarchical --top-module tb_top -Wno-fatal \
  -Mdir $(TOP_BUILD)/vl_$(1) -j $(TOP_VL_JOBS) --threads $(TOP_VL_THREADS) \
  --x-assign unique --x-initial unique \
  -CFLAGS "$(TOP_VL_CFLAGS)" \
  -MAKEFLAGS "OPT_FAST=$(TOP_VL_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(TOP_VL_OPT)" \
  $(TOP_VL_INCDIRS) rtl/lint/verilator.vlt dv/top/tb.vlt dv/top/tb_hier.vlt $(2) -F dv/top/tb.f $(3) \
  $(addprefix $(CURDIR)/,$(TOP_CXX_SRCS))

# $(call top_vl_run,NAME,SEED,PLUSARGS): run a Verilator build from a random start state
top_vl_run = $(TOP_BUILD)/vl_$(1)/Vtb_top +verilator+seed+$(2) +verilator+rand+reset+2 $(3)

TOP_VL_DEPS = $(TOP_CXX_SRCS) $(TOP_CXX_HDRS) dv/top/tb_top.sv dv/top/dgs_tb_pkg.sv \
  $(wildcard dv/top/*.svh) dv/top/tb.vlt dv/top/tb_hier.vlt $(wildcard rtl/*/*.sv rtl/*/*.svh)

$(TOP_BUILD)/vl_default/Vtb_top: $(TOP_VL_DEPS)
	@mkdir -p $(TOP_BUILD)
	$(call top_verilate,default,)

$(TOP_BUILD)/vl_lanes64/Vtb_top: $(TOP_VL_DEPS)
	@mkdir -p $(TOP_BUILD)
	$(call top_verilate,lanes64,+define+DGS_LANES=64)

$(TOP_BUILD)/vl_lanes64_sort1024/Vtb_top: $(TOP_VL_DEPS)
	@mkdir -p $(TOP_BUILD)
	$(call top_verilate,lanes64_sort1024,+define+DGS_LANES=64 +define+DGS_SORT_ENTRIES=1024)

.PHONY: test-top-verilator-smoke test-top-verilator-smoke-lanes64
test-top-verilator-smoke: $(TOP_BUILD)/vl_default/Vtb_top
	$(call top_vl_run,default,1,+TEST=smoke)

test-top-verilator-smoke-lanes64: $(TOP_BUILD)/vl_lanes64/Vtb_top
	$(call top_vl_run,lanes64,40,+TEST=smoke)

# Random start states at which an empty splat stream's payload reached the raster setup
.PHONY: test-top-verilator-fp16-out test-top-verilator-spill-small
test-top-verilator-fp16-out: $(TOP_BUILD)/vl_lanes64_sort1024/Vtb_top
	$(call top_vl_run,lanes64_sort1024,36,+TEST=scene +SCENE=fp16_out)

test-top-verilator-spill-small: $(TOP_BUILD)/vl_lanes64_sort1024/Vtb_top
	$(call top_vl_run,lanes64_sort1024,59,+TEST=spill_small +SCENE=exact_lists +VARIANT=0)

# ABORT AT EACH PHASE, SH DEGREES, OUTPUT FORMATS, TERMINATION POINTS AND BACKPRESSURE
TOP_TESTS += test-top-abort-fetch test-top-abort-pass1 test-top-abort-pass2
TOP_TESTS += test-top-abort-blend test-top-abort-last test-top-sh-degrees test-top-formats
TOP_TESTS += test-top-term-points test-top-axi-backpressure test-top-axil-backpressure
.PHONY: test-top-abort-fetch test-top-abort-pass1 test-top-abort-pass2 test-top-abort-blend
.PHONY: test-top-abort-last test-top-sh-degrees test-top-formats test-top-term-points
.PHONY: test-top-axi-backpressure test-top-axil-backpressure

test-top-abort-fetch: $(TOP_SO)
	$(call top_sim,70,+TEST=abort_phase +SCENE=abort_phases +VARIANT=0)

test-top-abort-pass1: $(TOP_SO)
	$(call top_sim,71,+TEST=abort_phase +SCENE=abort_phases +VARIANT=1)

test-top-abort-pass2: $(TOP_SO)
	$(call top_sim,72,+TEST=abort_phase +SCENE=abort_phases +VARIANT=2)

test-top-abort-blend: $(TOP_SO)
	$(call top_sim,73,+TEST=abort_phase +SCENE=abort_phases +VARIANT=3)

test-top-abort-last: $(TOP_SO)
	$(call top_sim,74,+TEST=abort_phase +SCENE=abort_phases +VARIANT=4)

test-top-sh-degrees: $(TOP_SO)
	$(call top_sim,75,+TEST=sh_degrees)

test-top-formats: $(TOP_SO)
	$(call top_sim,76,+TEST=formats)

test-top-term-points: $(TOP_SO)
	$(call top_sim,77,+TEST=termination_points)

test-top-axi-backpressure: $(TOP_SO)
	$(call top_sim,78,+TEST=axi_backpressure +SCENE=formats +VARIANT=15)

test-top-axil-backpressure: $(TOP_SO)
	$(call top_sim,79,+TEST=axil_backpressure +SCENE=smoke)

# PASS-TWO COUNT CHANGED BETWEEN THE PASSES, ABORT IN AN ERROR DRAIN AND IN A JOB'S FIRST CLOCKS
TOP_TESTS += test-top-internal test-top-internal-more test-top-abort-error test-top-abort-start
.PHONY: test-top-internal test-top-internal-more test-top-abort-error test-top-abort-start

test-top-internal: $(TOP_SO)
	$(call top_sim,80,+TEST=internal +SCENE=abort_phases +VARIANT=0)

test-top-internal-more: $(TOP_SO)
	$(call top_sim,83,+TEST=internal +SCENE=abort_phases +VARIANT=1)

test-top-abort-error: $(TOP_SO)
	$(call top_sim,81,+TEST=abort_error)

test-top-abort-start: $(TOP_SO)
	$(call top_sim,82,+TEST=abort_start)

# ABORT WHILE A POPPED JOB LOADS
TOP_TESTS += test-top-abort-load
.PHONY: test-top-abort-load

test-top-abort-load: $(TOP_SO)
	$(call top_sim,84,+TEST=abort_load)

# EACH REGISTER PORT DIRECTION WHILE A RESPONSE OF THE OTHER WAITS
TOP_TESTS += test-top-axil-directions
.PHONY: test-top-axil-directions

test-top-axil-directions: $(TOP_SO)
	$(call top_sim,85,+TEST=axil_directions)

# TERMINATION WINDOW OF THE 64-LANE BUILD
# The window is a constant per lane count in the test. Variant 4 of the scene drops more
# splats than any build's window, and the first and middle tiles drop 12 each.
TOP_TESTS += test-top-term-points-lanes64
.PHONY: test-top-term-points-lanes64

test-top-term-points-lanes64: $(TOP_SO)
	$(call top_sim,86,+TEST=termination_points +define+DGS_LANES=64)

# BLEND ARRAY TREE
# Stops while a tile is half drained, a job after a terminated last tile, and output at the
# dilation bound and with lane words near their width, bit for bit across lane counts
TOP_TESTS += test-top-abort-drain test-top-error-drain test-top-term-next test-top-term-next-lanes64
TOP_TESTS += test-top-lanes-extremes
.PHONY: test-top-abort-drain test-top-error-drain test-top-term-next test-top-term-next-lanes64
.PHONY: test-top-lanes-extremes

test-top-abort-drain: $(TOP_SO)
	$(call top_sim,87,+TEST=abort_drain)

test-top-error-drain: $(TOP_SO)
	$(call top_sim,88,+TEST=error_drain)

test-top-term-next: $(TOP_SO)
	$(call top_sim,89,+TEST=term_next)

test-top-term-next-lanes64: $(TOP_SO)
	$(call top_sim,90,+TEST=term_next +define+DGS_LANES=64)

# $(call top_lanes_dump,SEED,PLUSARGS,NAME): one scene at 256, 128 and 64 lanes, compared byte for byte
define top_lanes_dump
	$(call top_sim,$(1),$(2) +DUMP=$(TOP_BUILD)/$(3)_lanes256.bin)
	$(call top_sim,$(1),$(2) +define+DGS_LANES=128 +DUMP=$(TOP_BUILD)/$(3)_lanes128.bin)
	$(call top_sim,$(1),$(2) +define+DGS_LANES=64 +DUMP=$(TOP_BUILD)/$(3)_lanes64.bin)
	cmp $(TOP_BUILD)/$(3)_lanes256.bin $(TOP_BUILD)/$(3)_lanes128.bin
	cmp $(TOP_BUILD)/$(3)_lanes256.bin $(TOP_BUILD)/$(3)_lanes64.bin
endef

test-top-lanes-extremes: $(TOP_SO)
	$(call top_lanes_dump,91,+TEST=scene +SCENE=dilation +VARIANT=0,dilation)
	$(call top_lanes_dump,92,+TEST=scene +SCENE=lane_words,lane_words)

# TERMINATION BEHIND A TAKEN END TOKEN
# Write stalls fill the array's output buffer, so that a tile's TokEnd waits in the port stage
# when the tile terminates (cp_term_after_port_end of dv/top/tb_cover.sv).
TOP_TESTS += test-top-term-port-end
.PHONY: test-top-term-port-end

test-top-term-port-end: $(TOP_SO)
	$(call top_sim,93,+TEST=axi_backpressure +SCENE=termination_points +VARIANT=0)

# STOPS IN THE BINNER
# A read-back error or ABORT with the next job of fewer Gaussians, and ABORT swept over band
# planning
TOP_TESTS += test-top-stop-readback test-top-stop-plan
.PHONY: test-top-stop-readback test-top-stop-plan

test-top-stop-readback: $(TOP_SO)
	$(call top_sim,94,+TEST=stop_readback)

test-top-stop-plan: $(TOP_SO)
	$(call top_sim,95,+TEST=stop_plan)

# STOPS THAT MEET A WAITING FRONT-END OUTPUT OR A WAITING MEMORY REQUEST
TOP_TESTS += test-top-stop-outbuf test-top-stop-withdraw
.PHONY: test-top-stop-outbuf test-top-stop-withdraw

test-top-stop-outbuf: $(TOP_SO)
	$(call top_sim,96,+TEST=stop_outbuf)

test-top-stop-withdraw: $(TOP_SO)
	$(call top_sim,97,+TEST=stop_withdraw)

# GATE LEVEL
# The netlist of synth-top_gl (64 lanes, 1,024 sort entries, SH degree 3) over the platform's
# cell models and the macro models, outside the test run. Both start the block from unknown
# values. A start from random two-state values, as in test-top-smoke, took over 12 GB.
GL_NETLIST = $(BUILD_DIR)/syn/top_gl/netlist.v
GL_CELL_DIR = $(PLATFORM_DIR)/verilog/stdcell
GL_CELLS = $(wildcard $(GL_CELL_DIR)/*_RVT_*.v) $(GL_CELL_DIR)/empty.v
GL_SIM = $(call sim_netlist,$(GL_NETLIST),$(GL_CELLS))

.PHONY: test-gl-smoke test-gl-reset-x gl-netlist-check
gl-netlist-check:
	@test -s $(GL_NETLIST) || { echo "no netlist $(GL_NETLIST): run make synth-top_gl"; exit 1; }
	@test -n "$(findstring _SEQ_RVT_,$(GL_CELLS))" || { echo "no cell models in $(GL_CELL_DIR)"; exit 1; }

test-gl-smoke: $(TOP_SO) gl-netlist-check
	$(call sim_run,dv/top/tb_gl.f,tb_top,1,$(GL_SIM) $(call sim_dpi_lib,$(TOP_SO)) +TEST=smoke)

test-gl-reset-x: gl-netlist-check
	$(call sim_run,dv/top/tb_gl_reset.f,tb_gl_reset,1,$(GL_SIM))
