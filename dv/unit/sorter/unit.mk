UNIT_TESTS += test-sorter
test-sorter:
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,-GSortEntries=1024)
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,-GSortEntries=2048)
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,)

# One tile of 524,288 keys on each build, outside make test
test-sorter-huge:
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,-GSortEntries=1024 +huge)
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,-GSortEntries=2048 +huge)
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,+huge)

# Stream rate of a 20,000-key list at a memory latency of 150, default build
perf-sorter-long:
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,+perf_long)

.PHONY: test-sorter test-sorter-huge perf-sorter-long
