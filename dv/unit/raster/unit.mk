UNIT_TESTS += test-raster
test-raster:
	$(call sim_run,dv/unit/raster/tb.f,tb_raster,1,)
	$(call sim_run,dv/unit/raster/tb.f,tb_raster,2,+valid_pct=100 +ready_pct=100)
	$(call sim_run,dv/unit/raster/tb.f,tb_raster,3,+valid_pct=50 +ready_pct=25 $(call sim_random_init,3,dgs_raster_lane))
