UNIT_TESTS += test-mem
test-mem:
	$(call sim_run,dv/unit/mem/tb.f,tb_mem,1,$(call sim_random_init,1,dgs_mem_port))
