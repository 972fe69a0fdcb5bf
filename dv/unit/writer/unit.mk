UNIT_TESTS += test-writer
test-writer:
	$(call sim_run,dv/unit/writer/tb.f,tb_writer,1,)
