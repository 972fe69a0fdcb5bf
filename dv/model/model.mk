BUILD_DIR ?= build

MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD_DIR)/model
MODEL_FLAGS := -O2 -std=c++17 -ffp-contract=off -Wall -Wextra -Iinclude -I$(MODEL_DIR)
MODEL_LIB_SRCS := $(MODEL_DIR)/dgs_model.cpp $(MODEL_DIR)/dgs_scene.cpp
MODEL_DEPS := $(MODEL_LIB_SRCS) $(wildcard $(MODEL_DIR)/*.h) include/dgs_regs.h

.PHONY: model-selftest model-stats

$(MODEL_BUILD)/dgs_model_selftest: $(MODEL_DEPS) $(MODEL_DIR)/dgs_model_selftest.cpp
	@mkdir -p $(MODEL_BUILD)
	g++ $(MODEL_FLAGS) -o $@ $(MODEL_LIB_SRCS) $(MODEL_DIR)/dgs_model_selftest.cpp

$(MODEL_BUILD)/dgs_model_main: $(MODEL_DEPS) $(MODEL_DIR)/dgs_model_main.cpp
	@mkdir -p $(MODEL_BUILD)
	g++ $(MODEL_FLAGS) -o $@ $(MODEL_LIB_SRCS) $(MODEL_DIR)/dgs_model_main.cpp

model-selftest: $(MODEL_BUILD)/dgs_model_selftest
	$(MODEL_BUILD)/dgs_model_selftest

model-stats: $(MODEL_BUILD)/dgs_model_main
	$(MODEL_BUILD)/dgs_model_main all
