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

# Scatter rate at full size, 1440 x 1440 stereo and 512K Gaussians in random and
# in Morton order, with the 32 writes in flight of the memory port. About ten
# minutes and 4 GB, so it stays out of the unit tests.
.PHONY: perf-binner-full perf-binner-full-sets
perf-binner-full:
	$(call sim_run,dv/unit/binner/tb.f,tb_binner,1,+full)

# The random-order job with a larger combining buffer, WCB_SETS sets per bank
WCB_SETS ?= 1024
perf-binner-full-sets:
	$(call sim_run,dv/unit/binner/tb.f,tb_binner,1,+full +random_only +define+TB_WCB_SETS=$(WCB_SETS))
