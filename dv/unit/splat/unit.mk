UNIT_TESTS += test-splat
test-splat:
	$(call sim_run,dv/unit/splat/tb.f,tb_splat,1,)
