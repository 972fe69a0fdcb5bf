# LINE, BRANCH AND FUNCTIONAL COVERAGE
# Every testbench is verilated once per build with coverage on, each test runs that
# model with its own plusargs, and dv/coverage/report.py merges and checks the results.
COV_DIR := $(BUILD_DIR)/coverage
COV_RUN_DIR := $(COV_DIR)/runs
COV_JOBS ?= $(CORES)
COV_VL_JOBS ?= 2
COV_VL_OPTS = --coverage-line --coverage-user

# Most unit testbenches run for seconds, so their models are compiled without optimization.
# The runs of COV_UNIT_SLOW took minutes at -O0 and are compiled at -O1.
COV_UNIT_OPT ?= -O0
COV_UNIT_SLOW ?= fp_sweep sorter sorter1024 sorter2048
COV_UNIT_GROUPS ?= 4
cov_unit_opt = $(if $(filter $(1),$(COV_UNIT_SLOW)),-O1,$(COV_UNIT_OPT))
cov_makeflags = -MAKEFLAGS "OPT_FAST=$(call cov_unit_opt,$(1)) OPT_SLOW=-O0 OPT_GLOBAL=$(call cov_unit_opt,$(1))" \
  --output-groups $(COV_UNIT_GROUPS)
COV_ALL_TESTS :=

# UNIT BUILDS
# Each build compiles with its own COV_VL_JOBS jobs (MAKEFLAGS cleared). Under the job server
# every build held one slot and compiled its files one at a time.
# $(call cov_unit_verilate,NAME,TOP,FILELIST,OPTIONS)
cov_unit_verilate = MAKEFLAGS= verilator --binary --timing --assert --top-module $(2) -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -Mdir $(COV_DIR)/vl_$(1) -j $(COV_VL_JOBS) $(COV_VL_OPTS) \
  $(call cov_makeflags,$(1)) +incdir+$(CURDIR)/rtl/common rtl/lint/verilator.vlt dv/coverage/unit.vlt $(4) -F $(3) > $(COV_DIR)/vl_$(1).log 2>&1 \
  || { tail -30 $(COV_DIR)/vl_$(1).log; exit 1; }

COV_UNIT_DEPS = $(wildcard rtl/*/*.sv rtl/*/*.svh dv/unit/*/*.sv dv/unit/*/*.f) dv/coverage/unit.vlt

# $(call cov_unit_build,NAME,TOP,FILELIST,OPTIONS)
define cov_unit_build
COV_BIN_$(1) := $(COV_DIR)/vl_$(1)/V$(2)
$(COV_DIR)/vl_$(1)/V$(2): $(COV_UNIT_DEPS)
	@mkdir -p $(COV_DIR)
	@echo "verilate $(1)"
	@$$(call cov_unit_verilate,$(1),$(2),$(3),$(4))
endef

$(eval $(call cov_unit_build,binner,tb_binner,dv/unit/binner/tb.f,))
$(eval $(call cov_unit_build,binner_cover,tb_binner_cover,dv/unit/binner/tb_cover.f,))
$(eval $(call cov_unit_build,binner_delay,tb_binner_delay,dv/unit/binner/tb_delay.f,))
$(eval $(call cov_unit_build,binner_fix,tb_binner_fix,dv/unit/binner/tb_fix.f,))
$(eval $(call cov_unit_build,ctrl,tb_ctrl,dv/unit/ctrl/tb.f,))
$(eval $(call cov_unit_build,fp,tb_fp,dv/unit/fp/tb.f,))
$(eval $(call cov_unit_build,fp_sweep,tb_fp_sweep,dv/unit/fp/tb.f,))
$(eval $(call cov_unit_build,front,tb_front,dv/unit/front/tb.f,dv/unit/front/tb.vlt))
$(eval $(call cov_unit_build,front_sh0,tb_front,dv/unit/front/tb.f,dv/unit/front/tb.vlt -GShDegreeMax=0))
$(eval $(call cov_unit_build,mem,tb_mem,dv/unit/mem/tb.f,))
$(eval $(call cov_unit_build,ram,tb_ram,dv/unit/ram/tb.f,))
$(eval $(call cov_unit_build,sorter,tb_sorter,dv/unit/sorter/tb.f,))
$(eval $(call cov_unit_build,sorter1024,tb_sorter,dv/unit/sorter/tb.f,-GSortEntries=1024))
$(eval $(call cov_unit_build,sorter2048,tb_sorter,dv/unit/sorter/tb.f,-GSortEntries=2048))
$(eval $(call cov_unit_build,sorter128,tb_sorter,dv/unit/sorter/tb.f,-GSortEntries=128))
$(eval $(call cov_unit_build,splat,tb_splat,dv/unit/splat/tb.f,))
$(eval $(call cov_unit_build,writer,tb_writer,dv/unit/writer/tb.f,))

# TOP-LEVEL BUILD
# The 64-lane, 1,024-entry build. The sort sizes of the other builds are taken by the sorter
# unit tests. The raster testbench holds 256, 128 and 64-lane arrays in one model, too large
# to verilate here, so the raster is counted at 64 lanes and its 256-lane selections are
# listed in the exclusion file.
# The lane is not made a hierarchical block here. Verilator 5.052 builds a parameterized block
# on its own and then verilates it again inside the top level, and with --binary it verilated
# the top level three times over in nested makes.
# The model is single-threaded, since many runs share the machine. The build takes its own
# COV_TOP_VL_JOBS compile jobs (MAKEFLAGS cleared), not the job slots of make coverage.
COV_TOP_DEFINES = +define+DGS_LANES=64 +define+DGS_SORT_ENTRIES=1024
COV_TOP_VL_JOBS ?= $(CORES)
COV_TOP_OPT ?= -O1
COV_TOP_DIR = $(COV_DIR)/vl_top
COV_BIN_top := $(COV_TOP_DIR)/Vtb_top
COV_TOP_FILES = -F dv/top/tb.f dv/top/tb_cover.sv $(addprefix $(CURDIR)/,$(TOP_CXX_SRCS))

$(COV_BIN_top): $(TOP_VL_DEPS) dv/top/tb_cov.vlt dv/top/tb_cover.sv
	@mkdir -p $(COV_DIR)
	@echo "verilate top"
	@MAKEFLAGS= verilator --binary --timing --assert --top-module tb_top -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique -Mdir $(COV_TOP_DIR) -j $(COV_TOP_VL_JOBS) \
	  -CFLAGS "$(TOP_VL_CFLAGS)" -MAKEFLAGS "OPT_FAST=$(COV_TOP_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(COV_TOP_OPT)" \
	  $(COV_VL_OPTS) $(COV_TOP_DEFINES) $(TOP_VL_INCDIRS) rtl/lint/verilator.vlt dv/top/tb.vlt \
	  dv/top/tb_cov.vlt $(COV_TOP_FILES) > $(COV_DIR)/vl_top.log 2>&1 || { tail -30 $(COV_DIR)/vl_top.log; exit 1; }

# TESTS
# $(call cov_test,NAME,BUILD,SEED,PLUSARGS,DEPS). Registers start at zero unless the test
# asks for a random start, as the top-level tests and a few unit tests do.
COV_RANDOM = +verilator+rand+reset+2
define cov_test
COV_ALL_TESTS += $(1)
.PHONY: cov-run-$(1)
cov-run-$(1): $$(COV_BIN_$(2)) $(5)
	@dv/coverage/run.sh $(1) $(COV_RUN_DIR) $$(COV_BIN_$(2)) +verilator+seed+$(3) $(4)
endef

COV_FP_VECTORS = $(COV_DIR)/fp_vectors
$(COV_FP_VECTORS)/.done: dv/unit/fp/gen_vectors.py $(PYTHON_READY)
	$(PYTHON) dv/unit/fp/gen_vectors.py --out $(COV_FP_VECTORS) --seed $(SEED)
	@touch $@

# Top-level tests first and the longest of them first, so that the runs that set the wall
# time get the cores as soon as the top-level build is done. The runs of COV_LEFT_OUT stay
# targets of their own but are not part of make coverage. They are the longest, they run in
# make test, and in the runs of commit 4b11741 the other runs reached every point they reached.
COV_LEFT_OUT ?= top-throughput top-spill-term-passes top-long-random-mem top-spill-term \
  top-exact-lists top-spill-mem-error top-read-ahead top-long-lists top-axi-backpressure \
  top-term-merge-passes top-long-lists-short top-dilation
$(eval $(call cov_test,top-throughput,top,1,$(COV_RANDOM) +TEST=throughput))
$(eval $(call cov_test,top-spill-term-passes,top,58,$(COV_RANDOM) +TEST=random_mem +SCENE=spill_termination +VARIANT=4))
$(eval $(call cov_test,top-spill-term,top,57,$(COV_RANDOM) +TEST=random_mem +SCENE=spill_termination +VARIANT=0))
$(eval $(call cov_test,top-long-random-mem,top,53,$(COV_RANDOM) +TEST=random_mem +SCENE=exact_lists +VARIANT=0))
$(eval $(call cov_test,top-exact-lists-pass,top,51,$(COV_RANDOM) +TEST=scene +SCENE=exact_lists +VARIANT=4))
$(eval $(call cov_test,top-exact-lists,top,50,$(COV_RANDOM) +TEST=scene +SCENE=exact_lists +VARIANT=0))
$(eval $(call cov_test,top-spill-small,top,59,$(COV_RANDOM) +TEST=spill_small +SCENE=exact_lists +VARIANT=0))
$(eval $(call cov_test,top-spill-mem-error,top,60,$(COV_RANDOM) +TEST=spill_mem_error +SCENE=exact_lists +VARIANT=8))
$(eval $(call cov_test,top-read-ahead,top,61,$(COV_RANDOM) +TEST=random_mem +SCENE=read_ahead +VARIANT=0))
$(eval $(call cov_test,top-long-lists,top,25,$(COV_RANDOM) +TEST=scene +SCENE=long_lists))
$(eval $(call cov_test,top-term-merge-passes,top,31,$(COV_RANDOM) +TEST=scene +SCENE=termination_merge +VARIANT=1))
$(eval $(call cov_test,top-long-lists-short,top,26,$(COV_RANDOM) +TEST=scene +SCENE=long_lists +VARIANT=1))
$(eval $(call cov_test,top-term-merge,top,30,$(COV_RANDOM) +TEST=scene +SCENE=termination_merge))
$(eval $(call cov_test,top-axi-backpressure,top,78,$(COV_RANDOM) +TEST=axi_backpressure +SCENE=formats +VARIANT=15))
$(eval $(call cov_test,top-fullscreen,top,24,$(COV_RANDOM) +TEST=scene +SCENE=fullscreen))
$(eval $(call cov_test,top-band-keybuf,top,29,$(COV_RANDOM) +TEST=scene +SCENE=band_split +VARIANT=2))
$(eval $(call cov_test,top-band-cap,top,28,$(COV_RANDOM) +TEST=scene +SCENE=band_split +VARIANT=1))
$(eval $(call cov_test,top-band-split,top,27,$(COV_RANDOM) +TEST=scene +SCENE=band_split))
$(eval $(call cov_test,top-keybuf,top,14,$(COV_RANDOM) +TEST=scene +SCENE=keybuf_overflow))
$(eval $(call cov_test,top-formats,top,76,$(COV_RANDOM) +TEST=formats))
$(eval $(call cov_test,top-sh-degrees,top,75,$(COV_RANDOM) +TEST=sh_degrees))
$(eval $(call cov_test,top-regs,top,1,$(COV_RANDOM) +TEST=regs))
$(eval $(call cov_test,top-reset,top,2,$(COV_RANDOM) +TEST=reset))
$(eval $(call cov_test,top-queue-full,top,3,$(COV_RANDOM) +TEST=queue_full))
$(eval $(call cov_test,top-param,top,4,$(COV_RANDOM) +TEST=param))
$(eval $(call cov_test,top-mem-error,top,5,$(COV_RANDOM) +TEST=mem_error))
$(eval $(call cov_test,top-memerr-clear,top,46,$(COV_RANDOM) +TEST=memerr_clear))
$(eval $(call cov_test,top-dilation,top,47,$(COV_RANDOM) +TEST=dilation))
$(eval $(call cov_test,top-smoke,top,1,$(COV_RANDOM) +TEST=smoke))
$(eval $(call cov_test,top-fp32,top,6,$(COV_RANDOM) +TEST=scene +SCENE=fp32_records))
$(eval $(call cov_test,top-fp32-sh0,top,7,$(COV_RANDOM) +TEST=scene +SCENE=fp32_records +VARIANT=1))
$(eval $(call cov_test,top-fp16-out,top,8,$(COV_RANDOM) +TEST=scene +SCENE=fp16_out))
$(eval $(call cov_test,top-fp16-out-seed1,top,1,$(COV_RANDOM) +TEST=scene +SCENE=fp16_out))
$(eval $(call cov_test,top-planes,top,9,$(COV_RANDOM) +TEST=scene +SCENE=planes))
$(eval $(call cov_test,top-one-view,top,10,$(COV_RANDOM) +TEST=scene +SCENE=one_view))
$(eval $(call cov_test,top-one-view-unused,top,11,$(COV_RANDOM) +TEST=scene +SCENE=one_view +VARIANT=1))
$(eval $(call cov_test,top-nonfinite,top,12,$(COV_RANDOM) +TEST=scene +SCENE=nonfinite))
$(eval $(call cov_test,top-cull-planes,top,13,$(COV_RANDOM) +TEST=scene +SCENE=cull_planes))
$(eval $(call cov_test,top-queue,top,15,$(COV_RANDOM) +TEST=queue +SCENE=back_to_back))
$(eval $(call cov_test,top-random-mem,top,16,$(COV_RANDOM) +TEST=random_mem +SCENE=smoke))
$(eval $(call cov_test,top-equal-depths,top,20,$(COV_RANDOM) +TEST=scene +SCENE=equal_depths))
$(eval $(call cov_test,top-near-straddle,top,21,$(COV_RANDOM) +TEST=scene +SCENE=near_straddle))
$(eval $(call cov_test,top-needles,top,22,$(COV_RANDOM) +TEST=scene +SCENE=needles))
$(eval $(call cov_test,top-needles-det,top,23,$(COV_RANDOM) +TEST=scene +SCENE=needles +VARIANT=2))
$(eval $(call cov_test,top-abort-fetch,top,70,$(COV_RANDOM) +TEST=abort_phase +SCENE=abort_phases +VARIANT=0))
$(eval $(call cov_test,top-abort-pass1,top,71,$(COV_RANDOM) +TEST=abort_phase +SCENE=abort_phases +VARIANT=1))
$(eval $(call cov_test,top-abort-pass2,top,72,$(COV_RANDOM) +TEST=abort_phase +SCENE=abort_phases +VARIANT=2))
$(eval $(call cov_test,top-abort-blend,top,73,$(COV_RANDOM) +TEST=abort_phase +SCENE=abort_phases +VARIANT=3))
$(eval $(call cov_test,top-abort-last,top,74,$(COV_RANDOM) +TEST=abort_phase +SCENE=abort_phases +VARIANT=4))
$(eval $(call cov_test,top-term-points,top,77,$(COV_RANDOM) +TEST=termination_points))
$(eval $(call cov_test,top-axil-backpressure,top,79,$(COV_RANDOM) +TEST=axil_backpressure +SCENE=smoke))
$(eval $(call cov_test,top-internal,top,80,$(COV_RANDOM) +TEST=internal +SCENE=abort_phases +VARIANT=0))
$(eval $(call cov_test,top-internal-more,top,83,$(COV_RANDOM) +TEST=internal +SCENE=abort_phases +VARIANT=1))
$(eval $(call cov_test,top-abort-error,top,81,$(COV_RANDOM) +TEST=abort_error))
$(eval $(call cov_test,top-abort-start,top,82,$(COV_RANDOM) +TEST=abort_start))
$(eval $(call cov_test,top-abort-load,top,84,$(COV_RANDOM) +TEST=abort_load))
$(eval $(call cov_test,top-abort-drain,top,87,$(COV_RANDOM) +TEST=abort_drain))
$(eval $(call cov_test,top-error-drain,top,88,$(COV_RANDOM) +TEST=error_drain))

$(eval $(call cov_test,binner,binner,1,))
$(eval $(call cov_test,binner-cover,binner_cover,1,))
$(eval $(call cov_test,binner-delay,binner_delay,1,))
$(eval $(call cov_test,binner-fix,binner_fix,1,))
$(eval $(call cov_test,ctrl,ctrl,1,$(COV_RANDOM)))
$(eval $(call cov_test,fp,fp,1,+vectors=$(COV_FP_VECTORS),$(COV_FP_VECTORS)/.done))
$(eval $(call cov_test,fp-sweep,fp_sweep,1,))
$(eval $(call cov_test,front,front,1,))
$(eval $(call cov_test,front-sh0,front_sh0,2,))
$(eval $(call cov_test,front-3,front,3,))
$(eval $(call cov_test,mem,mem,1,$(COV_RANDOM)))
$(eval $(call cov_test,ram,ram,$(SEED),))
$(eval $(call cov_test,sorter1024,sorter1024,1,))
$(eval $(call cov_test,sorter2048,sorter2048,1,))
$(eval $(call cov_test,sorter-two-pass,sorter128,1,+two_pass))
$(eval $(call cov_test,sorter,sorter,1,))
$(eval $(call cov_test,splat,splat,1,))
$(eval $(call cov_test,writer,writer,1,))

# Coverage runs listed as failing in doc/known_issues.rst are reported and do not fail the target
COV_KNOWN_FAIL = $(patsubst cov-run-%,%,$(call known_issues,Failing tests,cov-run-[a-z0-9_-]*))

# TARGETS
# The top-level part and the unit part run as two makes with their own job slots, because in
# one make the unit builds held every slot while the top-level runs waited on them.
COV_UNIT_JOBS ?= $(HALF_CORES)
COV_TESTS = $(filter-out $(COV_LEFT_OUT),$(COV_ALL_TESTS))
COV_TOP_TESTS = $(filter top-%,$(COV_TESTS))
COV_UNIT_TESTS = $(filter-out top-%,$(COV_TESTS))

.PHONY: coverage coverage-runs coverage-top-runs coverage-unit-runs coverage-report
coverage:
	@rm -rf $(COV_RUN_DIR)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(COV_UNIT_JOBS) coverage-unit-runs & units=$$!; \
	$(MAKE) --no-print-directory -k -j $(COV_JOBS) coverage-top-runs; \
	wait $$units; \
	echo "coverage: builds and runs took $$(( $$(date +%s) - start )) s"
	@$(MAKE) --no-print-directory coverage-report

coverage-runs: coverage-top-runs coverage-unit-runs

coverage-top-runs: $(addprefix cov-run-,$(COV_TOP_TESTS))

coverage-unit-runs: $(addprefix cov-run-,$(COV_UNIT_TESTS))

coverage-report:
	@verilator_coverage --write $(COV_DIR)/merged.dat $(wildcard $(COV_RUN_DIR)/*.dat)
	@rm -rf $(COV_DIR)/annotated
	@verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null
	@python3 dv/coverage/report.py --merged $(COV_DIR)/merged.dat --runs $(COV_RUN_DIR) \
	  --tests "$(COV_TESTS)" --known-fail "$(patsubst test-%,%,$(KNOWN_FAIL)) $(COV_KNOWN_FAIL)" --exclusions dv/coverage/exclusions.txt \
	  --filelists "$(addprefix rtl/dgs_,$(addsuffix .f,$(BUILDS)))" --out $(COV_DIR)/report.txt
