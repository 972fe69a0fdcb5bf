UNIT_TESTS += test-sorter test-sorter-two-pass
test-sorter:
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,-GSortEntries=1024)
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,-GSortEntries=2048)
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,)

# Two spill passes take 256 S + 1 keys, so they run at 128 sort entries, below the shipped
# builds. The sorter does not run at 64, where the list beat count is too narrow for a
# 16-beat burst.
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

.PHONY: test-sorter test-sorter-two-pass test-sorter-huge perf-sorter-long
