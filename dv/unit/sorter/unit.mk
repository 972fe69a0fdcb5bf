UNIT_TESTS += test-sorter
test-sorter:
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,-GSortEntries=1024)
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,-GSortEntries=2048)
	$(call sim_run,dv/unit/sorter/tb.f,tb_sorter,1,)
