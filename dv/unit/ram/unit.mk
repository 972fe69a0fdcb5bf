UNIT_TESTS += test-ram
# The wrappers run against each read-during-write behaviour of the macro models
test-ram:
	$(call sim_run,dv/unit/ram/tb.f,tb_ram,$(SEED),)
	$(call sim_run,dv/unit/ram/tb_new_data.f,tb_ram,$(SEED),)
	$(call sim_run,dv/unit/ram/tb_x_data.f,tb_ram,$(SEED),)
