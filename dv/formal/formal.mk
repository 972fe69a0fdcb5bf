# FORMAL PROOFS
# Every dv/formal/*/*.sby runs, splat fetch's own proofs included. A proof that
# is not PASS, times out or leaves no status fails the target, unless it fails
# with a counterexample and doc/known_issues.rst lists it as ``formal-<proof>``.
FORMAL_DIR ?= $(BUILD_DIR)/formal
FORMAL_JOBS ?= 2
FORMAL_SECONDS ?= 900
FORMAL_PROOFS = $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_KNOWN_FAIL ?= $(strip $(shell sed -n 's/^- ``formal-\([a-z0-9_]*\)``.*/\1/p' doc/known_issues.rst 2>/dev/null))

.PHONY: formal

formal:
	@FORMAL_KNOWN_FAIL="$(FORMAL_KNOWN_FAIL)" dv/formal/run_proofs.sh $(FORMAL_DIR) $(FORMAL_JOBS) $(FORMAL_SECONDS) $(FORMAL_PROOFS)
