# FORMAL PROOFS
# Every dv/formal/*/*.sby runs, splat fetch's own proofs included. A proof that
# is not PASS, times out or leaves no status fails the target.
FORMAL_DIR ?= $(BUILD_DIR)/formal
FORMAL_JOBS ?= 2
FORMAL_SECONDS ?= 900
FORMAL_PROOFS = $(sort $(wildcard dv/formal/*/*.sby))

.PHONY: formal

formal:
	@dv/formal/run_proofs.sh $(FORMAL_DIR) $(FORMAL_JOBS) $(FORMAL_SECONDS) $(FORMAL_PROOFS)
