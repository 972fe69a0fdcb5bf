BUILD_DIR ?= build
SEED ?= 1
LOG_DIR := $(BUILD_DIR)/logs
BUILDS := default lanes128 lanes64 sort2048 sort1024 sh0

# JOBS
# Every job count follows the cores. The top-level simulations and lint runs hold up to
# 2.5 GB each, so the targets that start them one per core are also held to the memory.
CORES := $(shell nproc)
MEMORY_GB := $(shell awk '/^MemTotal:/ { print int($$2 / 1048576) }' /proc/meminfo)
HEAVY_JOBS := $(shell awk 'BEGIN { n = int($(MEMORY_GB) / 2.5); if (n > $(CORES)) n = $(CORES); \
  if (n < 1) n = 1; print n }')
HALF_CORES := $(shell awk 'BEGIN { n = int($(CORES) / 2); print (n < 1) ? 1 : n }')
LINT_JOBS ?= $(HEAVY_JOBS)

# PYTHON
# The packages of dv/requirements.txt go into a virtual environment under the build folder,
# because Debian's own Python refuses installs outside one. The mutant copies take the tree's
# own environment through VENV.
VENV ?= $(abspath $(BUILD_DIR))/venv
PYTHON = $(VENV)/bin/python3
PYTHON_READY = $(VENV)/requirements.txt

# KNOWN ISSUES
# $(call known_issues,SECTION,PATTERN): the names that begin the bullets of one
# section of doc/known_issues.rst, in double back quotes, where they match PATTERN
known_issues = $(strip $(shell awk -v want='$(1)' -v pattern='^$(2)$$' \
  '/^-+$$/ && previous != "" { section = previous } \
   section == want && match($$0, /^- ``[^`]+``/) { name = substr($$0, 5, RLENGTH - 6); \
     if (name ~ pattern) print name } \
   { previous = $$0 }' doc/known_issues.rst))

include tools/tools.mk
include syn/syn.mk

UNIT_TESTS :=
TOP_TESTS :=
include dv/model/model.mk
UNIT_TESTS += model-selftest
include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/top/top.mk)
include dv/formal/formal.mk
include dv/coverage/coverage.mk

.PHONY: all lint lint-verilator lint-slang elab test test-unit test-top mutants rtl-parse tool-check clean venv

all: lint elab test

$(PYTHON_READY): dv/requirements.txt
	@if cmp -s $< $@; then touch $@; else \
	  echo "python environment $(VENV)"; \
	  rm -rf $(VENV) && python3 -m venv $(VENV) && \
	  $(PYTHON) -m pip install --quiet --disable-pip-version-check --no-cache-dir -r $< && \
	  cp $< $@; \
	fi

venv: $(PYTHON_READY)

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	@mkdir -p $(LOG_DIR)
	@echo $(BUILDS) | tr ' ' '\n' | xargs -P $(LINT_JOBS) -I{} sh -c \
	  'verilator --lint-only -Wall --top-module dgs_top rtl/lint/verilator.vlt \
	     -F rtl/dgs_{}.f > $(LOG_DIR)/lint-{}.log 2>&1 && echo "verilator lint: {} clean" || \
	   { echo "verilator lint: {} FAILED"; cat $(LOG_DIR)/lint-{}.log; exit 255; }'

lint-slang:
	@for b in $(BUILDS); do \
	  echo "slang lint: $$b"; \
	  slang --top dgs_top --error-limit 20 -F rtl/dgs_$$b.f || exit 1; \
	done

# ELABORATION
elab:
	@for b in $(BUILDS); do \
	  echo "elab: $$b"; \
	  (cd rtl && $(call elab_run,dgs_$$b.f,dgs_top)) || exit 1; \
	done

# TESTS
# Tests named in KNOWN_FAIL are listed known issues: they run and are reported,
# and their failure does not fail the target.
KNOWN_FAIL ?= $(call known_issues,Failing tests,test-[a-z0-9_-]*)

TEST_JOBS ?= $(HEAVY_JOBS)

# The longest tests, longest first. They start ahead of the rest so that they do not end last.
TEST_FIRST ?= test-top-spill-term-passes test-top-throughput test-top-long-lists test-sorter \
  test-top-lanes-identical test-top-bands-identical test-top-sort1024 test-top-term-merge-passes \
  test-top-exact-lists test-top-exact-lists-pass test-top-long-lists-short \
  test-top-exact-lists-default test-top-long-random-mem test-top-long-identical

test: test-prep
	@KNOWN_FAIL="$(KNOWN_FAIL)" TEST_FIRST="$(TEST_FIRST)" dv/run_tests.sh $(LOG_DIR) $(TEST_JOBS) \
	  $(UNIT_TESTS) $(TOP_TESTS)

test-unit: $(UNIT_TESTS)

test-top: $(TOP_TESTS)

# MUTANTS
# Deliberate test bugs of dv/mutants/table.tsv, each applied to a copy of the
# tree. Only units whose own tests pass are run, and run.sh checks each test
# on an unmutated copy first, or takes its pass from a make test run on the
# same tree content (MUTANT_TEST_LOGS). A mutated run ends at its first error.
# A survivor passes if its own proof script dv/mutants/equiv_M<nn>.sh passes.
# Otherwise it fails the target unless doc/known_issues.rst lists it as
# ``M<nn>`` under "Mutants waived as equivalent", which may hold two rows at
# most, or under "Mutants awaiting a test or proof".
MUTANT_UNITS ?= ctrl mem fp front binner sorter splat raster writer
MUTANT_JOBS ?= $(HEAVY_JOBS)
MUTANT_TEST_LOGS ?= $(abspath $(LOG_DIR))
# Rows of the slowest tests start first, so that they do not form the tail of the run
MUTANT_FIRST ?= test-sorter test-raster
MUTANT_IDS = $(shell awk -F'\t' 'BEGIN { split("$(MUTANT_UNITS)", u, " "); for (i in u) keep[u[i]] = 1; \
  split("$(MUTANT_FIRST)", f, " "); for (i in f) first[f[i]] = 1 } \
  !/^\#/ && ($$2 in keep) { print (($$7 in first) ? 0 : 1), $$1 }' dv/mutants/table.tsv | \
  sort -s -k1,1n | cut -d' ' -f2)
MUTANT_WAIVED = $(call known_issues,Mutants waived as equivalent,M[0-9]*)
MUTANT_AWAITING = $(call known_issues,Mutants awaiting a test or proof,M[0-9]*)
MUTANT_WAIVED_MAX := 2

# The rows run from a snapshot of the tree, so that edits during the run reach
# neither the copies nor the baselines.
mutants: $(PYTHON_READY)
	@if [ $(words $(MUTANT_WAIVED)) -gt $(MUTANT_WAIVED_MAX) ]; then \
	  echo "mutants: $(words $(MUTANT_WAIVED)) rows waived as equivalent ($(MUTANT_WAIVED)), at most $(MUTANT_WAIVED_MAX)"; \
	  exit 1; fi
	@rm -rf $(BUILD_DIR)/mutants
	@mkdir -p $(BUILD_DIR)/mutants/source
	@cp -r Makefile rtl dv include tools doc syn $(BUILD_DIR)/mutants/source/
	@echo $(MUTANT_IDS) | tr ' ' '\n' | grep . | \
	  MUTANT_DIR=$(abspath $(BUILD_DIR))/mutants MUTANT_TEST_LOGS=$(MUTANT_TEST_LOGS) VENV=$(VENV) \
	  xargs -P $(MUTANT_JOBS) -n 1 \
	  $(BUILD_DIR)/mutants/source/dv/mutants/run.sh | sort > $(BUILD_DIR)/mutants/results.txt
	@cat $(BUILD_DIR)/mutants/results.txt
	@bad=$$(grep -v -E ' (killed|equivalent|line-gone|no-build)' $(BUILD_DIR)/mutants/results.txt | \
	  awk '{print $$1}' | grep -v -x -F -e x $(addprefix -e ,$(MUTANT_WAIVED) $(MUTANT_AWAITING)) || true); \
	killed=$$(grep -c ' killed' $(BUILD_DIR)/mutants/results.txt || true); \
	echo "mutants: $$killed killed of $$(wc -l < $(BUILD_DIR)/mutants/results.txt) run"; \
	if [ -n "$$bad" ]; then echo "mutants not killed and not listed: $$bad"; exit 1; fi

rtl-parse:
	@slang --top dgs_top --error-limit 5 -q -F rtl/dgs_default.f

tool-check:
	@for t in $(TOOL_COMMANDS); do \
	  command -v $$t > /dev/null || { echo "missing tool: $$t"; exit 1; }; \
	done

clean:
	rm -rf $(BUILD_DIR)
