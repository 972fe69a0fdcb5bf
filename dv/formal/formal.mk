# FORMAL PROOFS
# Every dv/formal/*/*.sby but those of FORMAL_LONG runs, splat fetch's own proofs
# included. A proof that is not PASS, times out or leaves no status fails the
# target, unless it fails with a counterexample and doc/known_issues.rst lists
# it as ``formal-<proof>``. make formal-long runs the proofs of FORMAL_LONG,
# which take about ten minutes alone and are left out of CI.
FORMAL_DIR ?= $(BUILD_DIR)/formal
FORMAL_JOBS ?= $(CORES)
FORMAL_SECONDS ?= 900
FORMAL_LONG ?= sorter_merge4_empty_g8
FORMAL_ALL = $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_LONG_PROOFS = $(foreach proof,$(FORMAL_LONG),$(filter %/$(proof).sby,$(FORMAL_ALL)))
FORMAL_PROOFS = $(filter-out $(FORMAL_LONG_PROOFS),$(FORMAL_ALL))

# The longest proofs, longest first. They start ahead of the rest so that they do not end last.
FORMAL_FIRST ?= splat_queue sorter_path_runs256 sorter_load sorter_path_full_rate sorter_scratch_merge_two_regions sorter_merger sorter_scratch_merge_reach sorter_run_writer sorter_scratch_merge
FORMAL_ORDER = $(foreach proof,$(FORMAL_FIRST),$(filter %/$(proof).sby,$(FORMAL_PROOFS))) \
  $(filter-out $(foreach proof,$(FORMAL_FIRST),%/$(proof).sby),$(FORMAL_PROOFS))
FORMAL_KNOWN_FAIL ?= $(patsubst formal-%,%,$(call known_issues,Failing tests,formal-[a-z0-9_]*))

.PHONY: formal formal-long

formal:
	@FORMAL_KNOWN_FAIL="$(FORMAL_KNOWN_FAIL)" dv/formal/run_proofs.sh $(FORMAL_DIR) $(FORMAL_JOBS) $(FORMAL_SECONDS) $(FORMAL_ORDER)

formal-long:
	@FORMAL_KNOWN_FAIL="$(FORMAL_KNOWN_FAIL)" dv/formal/run_proofs.sh $(FORMAL_DIR)-long $(FORMAL_JOBS) \
	  $(FORMAL_SECONDS) $(FORMAL_LONG_PROOFS)
