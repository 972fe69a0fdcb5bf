UNIT_TESTS += test-binner test-binner-cover
.PHONY: test-binner test-binner-cover perf-binner

test-binner:
	$(call sim_run,dv/unit/binner/tb.f,tb_binner,1,)

test-binner-cover:
	$(call sim_run,dv/unit/binner/tb_cover.f,tb_binner_cover,1,)

# Measured scene of the specification: pass-one cycles and scatter rate
perf-binner:
	$(call sim_run,dv/unit/binner/tb.f,tb_binner,1,+scene=measured)
