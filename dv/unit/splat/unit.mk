UNIT_TESTS += test-splat
test-splat:
	$(call sim_run,dv/unit/splat/tb.f,tb_splat,1,)

# Lost blend clocks of the measured scene, sorted by what splat fetch shows (not a test)
.PHONY: perf-splat-idle
perf-splat-idle: test-prep
	$(call top_sim,1,dv/unit/splat/splat_probe.sv $(call sim_also_top,dgs_splat_probe) +TEST=throughput)
