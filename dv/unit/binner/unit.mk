UNIT_TESTS += test-binner test-binner-cover test-binner-delay test-binner-fix
.PHONY: test-binner test-binner-cover test-binner-delay test-binner-fix perf-binner

test-binner:
	$(call sim_run,dv/unit/binner/tb.f,tb_binner,1,)

test-binner-cover:
	$(call sim_run,dv/unit/binner/tb_cover.f,tb_binner_cover,1,)

test-binner-delay:
	$(call sim_run,dv/unit/binner/tb_delay.f,tb_binner_delay,1,)

# Measured scene of the specification: pass-one cycles and scatter rate
perf-binner:
	$(call sim_run,dv/unit/binner/tb.f,tb_binner,1,+scene=measured)

# Directed rounding of the float to fixed-point conversion
test-binner-fix:
	$(call sim_run,dv/unit/binner/tb_fix.f,tb_binner_fix,1,)
