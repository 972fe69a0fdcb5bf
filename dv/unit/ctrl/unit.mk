UNIT_TESTS += test-ctrl
test-ctrl:
	$(call sim_run,dv/unit/ctrl/tb.f,tb_ctrl,1,$(call sim_random_init,1,dgs_ctrl))
