UNIT_TESTS += test-front
test-front:
	$(call sim_run,dv/unit/front/tb.f,tb_front,1,)
	$(call sim_run,dv/unit/front/tb.f,tb_front,2,-GShDegreeMax=0)
	$(call sim_run,dv/unit/front/tb.f,tb_front,3,)
