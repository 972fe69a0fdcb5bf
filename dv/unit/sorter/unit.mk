UNIT_TESTS += test-sorter test-sorter-two-pass test-sorter-size-check
test-sorter:
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,-GSortEntries=1024)
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,-GSortEntries=2048)
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,)

# Two spill passes take 256 S + 1 keys, so they run at 128 sort entries, below the shipped
# builds. The sorter does not run at 64, where the list beat count is too narrow for a
# 16-beat burst, and its size check stops such a build.
test-sorter-two-pass:
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,-GSortEntries=128 +two_pass)

# One tile of 524,288 keys on each build, outside make test
test-sorter-huge:
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,-GSortEntries=1024 +huge)
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,-GSortEntries=2048 +huge)
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,+huge)

# Stream rate of a 20,000-key list at a memory latency of 150, default build
perf-sorter-long:
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,+perf_long)

# The sorter refuses to elaborate at 64 entries, at a size that is not a power of two and at
# 8,192, where a list of S keys would need 32 runs of 256. It accepts 128, with runs of 64.
SORTER_RTL = $(BUILD_DIR)/sorter_rtl.f
test-sorter-size-check:
	@mkdir -p $(BUILD_DIR)
	@grep -v -e '^tb_' -e 'props' dv/unit/sorter/tb.f | sed 's|\.\./\.\./\.\./|$(CURDIR)/|' > $(SORTER_RTL)
	@for size in 64 3000 8192; do \
	  if slang --top dgs_sorter -G SortEntries=$$size -F $(SORTER_RTL) -q > $(BUILD_DIR)/sorter_size_$$size.log 2>&1; then \
	    echo "test-sorter-size-check: SortEntries=$$size elaborated"; exit 1; fi; \
	  grep -q "SortEntries = $$size is not supported" $(BUILD_DIR)/sorter_size_$$size.log || \
	    { cat $(BUILD_DIR)/sorter_size_$$size.log; echo "test-sorter-size-check: no size message"; exit 1; }; \
	done
	@for size in 128 4096; do \
	  slang --top dgs_sorter -G SortEntries=$$size -F $(SORTER_RTL) -q > $(BUILD_DIR)/sorter_size_$$size.log 2>&1 || \
	    { cat $(BUILD_DIR)/sorter_size_$$size.log; echo "test-sorter-size-check: SortEntries=$$size refused"; exit 1; }; \
	done
	@echo "test-sorter-size-check: 64, 3000 and 8192 refused, 128 and 4096 accepted"

.PHONY: test-sorter test-sorter-two-pass test-sorter-size-check test-sorter-huge perf-sorter-long

# One merge stage alone at one group per run in flops and at 16 and 32 in the RAM wrapper
UNIT_TESTS += test-sorter-merge4
SORTER_MERGE4_F = $(BUILD_DIR)/sorter_merge4.f
test-sorter-merge4:
	@mkdir -p $(BUILD_DIR)
	@{ grep -v -e '^tb_' -e 'props' dv/unit/sorter/tb.f | sed 's|\.\./\.\./\.\./|$(CURDIR)/|'; \
	  echo $(CURDIR)/dv/unit/sorter/tb_sorter_merge4.sv; } > $(SORTER_MERGE4_F)
	$(call sim_run,$(SORTER_MERGE4_F),tb_sorter_merge4,$(SEED),-GGroups=1)
	$(call sim_run,$(SORTER_MERGE4_F),tb_sorter_merge4,$(SEED),-GGroups=16)
	$(call sim_run,$(SORTER_MERGE4_F),tb_sorter_merge4,$(SEED),-GGroups=32)

.PHONY: test-sorter-merge4
