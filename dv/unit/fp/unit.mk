UNIT_TESTS += test-fp test-fp-sweep

FP_VECTORS = $(BUILD_DIR)/fp/vectors

test-fp: $(PYTHON_READY)
	$(PYTHON) dv/unit/fp/gen_vectors.py --out $(FP_VECTORS) --seed $(SEED)
	$(call sim_run,dv/unit/fp/tb.f,tb_fp,1,+vectors=$(FP_VECTORS))

test-fp-sweep:
	$(call sim_run,dv/unit/fp/tb.f,tb_fp_sweep,1,)
