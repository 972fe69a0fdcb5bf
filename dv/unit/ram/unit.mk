UNIT_TESTS += test-ram
test-ram:
	$(call sim_run,dv/unit/ram/tb.f,tb_ram,$(SEED),)
