BUILD_DIR ?= build
SEED ?= 1
BUILDS := default lanes128 lanes64 sort2048 sort1024 sh0

include tools/tools.mk

UNIT_TESTS :=
TOP_TESTS :=
include $(wildcard dv/unit/*/unit.mk)
-include dv/top/top.mk

.PHONY: all lint lint-verilator lint-slang elab test test-unit test-top clean

all: lint elab test

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	@for b in $(BUILDS); do \
	  echo "verilator lint: $$b"; \
	  verilator --lint-only -Wall --top-module dgs_top rtl/lint/verilator.vlt \
	    -F rtl/dgs_$$b.f || exit 1; \
	done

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
test: test-unit test-top

test-unit: $(UNIT_TESTS)

test-top: $(TOP_TESTS)

clean:
	rm -rf $(BUILD_DIR)
