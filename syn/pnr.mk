PNR_DIR := $(BUILD_DIR)/pnr
PNR_THREADS ?= 3

# RUNS
# Any synthesis run of syn/syn.mk with settings in syn/config.mk can be laid
# out as pnr-<run>. make pnr takes the units below, and doc/timing.rst
# ("Layout") says why the others are left out.
PNR_RUNS := fetch ctrl mem_port splat_fetch raster_lane sh project sorter1024 \
  tile_writer binner_cover binner

# $(call pnr_results,RUN): results folder of the flow
pnr_results = $(abspath $(PNR_DIR)/$(1)/results/asap7/dgs_$(1)/base)

define pnr_unit
.PHONY: pnr-$(1)
pnr-$(1): SYN_THREADS = $(PNR_THREADS)
pnr-$(1):
	@rm -rf $(PNR_DIR)/$(1) $(SYN_DIR)/$(1)/stages
	@mkdir -p $(call pnr_results,$(1))
	@$(MAKE) --no-print-directory synth-$(1) SYN_THREADS=$(PNR_THREADS) SYN_STAGES=$(abspath $(SYN_DIR)/$(1)/stages)

# The flow takes the netlist and constraints as synthesized, and is kept from
# synthesizing again by marking both files old.
	@cp $(SYN_DIR)/$(1)/netlist.v $(call pnr_results,$(1))/1_2_yosys.v
	@cp $(SYN_SDC) $(call pnr_results,$(1))/1_2_yosys.sdc
	@start=$$$$(date +%s); \
	if $$(call pnr_flow,$(PNR_DIR)/$(1),DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/$(1)) PNR_RUN=$(1) \
	    DESIGN_NAME=$(SYN_TOP_$(1)) SYNTH_NETLIST_FILES=$(abspath $(SYN_DIR)/$(1)/netlist.v) \
	    NUM_CORES=$(PNR_THREADS) \
	    -o $(call pnr_results,$(1))/1_2_yosys.v \
	    -o $(call pnr_results,$(1))/1_2_yosys.sdc) > $(PNR_DIR)/$(1)/flow.log 2>&1; then \
	  echo "layout $$$$(( $$$$(date +%s) - start ))" > $(PNR_DIR)/$(1)/time.txt; \
	else \
	  echo "pnr-$(1): layout failed, see $(PNR_DIR)/$(1)/flow.log"; exit 1; \
	fi

	@$(MAKE) --no-print-directory eq-$(1)
	@python3 syn/pnr_report.py $(PNR_DIR) $(1)

# Equivalence of the routed netlist of a run with its RTL
.PHONY: eq-$(1)
eq-$(1): SYN_THREADS = $(PNR_THREADS)
eq-$(1):
	@rm -rf $(PNR_DIR)/$(1)/eq
	@mkdir -p $(PNR_DIR)/$(1)/eq/in
	@cp $(call pnr_results,$(1))/6_final.v $(PNR_DIR)/$(1)/eq/in/net.v
	@cp -r $(SYN_DIR)/$(1)/stages $(PNR_DIR)/$(1)/eq/in/stages
	@start=$$$$(date +%s); \
	if $$(call eq_ref,$(SYN_TOP_$(1)),$(abspath $(SYN_DIR)/$(1)/files.f),$(SYN_PARAMETERS_$(1)),$(SYN_MACRO_LIBS),$(PNR_DIR)/$(1)/eq/in/ref.v) \
	    > $(PNR_DIR)/$(1)/eq/ref.log 2>&1; then \
	  $$(call eq_run,$(PNR_DIR)/$(1)/eq,$(SYN_TOP_$(1)),$(SYN_SLOW_LIBS),clk_i); \
	  echo "exit $$$$?" > $(PNR_DIR)/$(1)/eq/status; \
	else \
	  echo "reference failed" > $(PNR_DIR)/$(1)/eq/status; \
	fi; \
	sed -i '/^equivalence /d' $(PNR_DIR)/$(1)/time.txt; \
	echo "equivalence $$$$(( $$$$(date +%s) - start ))" >> $(PNR_DIR)/$(1)/time.txt
endef

$(foreach run,$(patsubst synth-%,%,$(SYN_UNITS)),$(eval $(call pnr_unit,$(run))))

# Every run, then the report of all; a run that fails does not stop the others
.PHONY: pnr
pnr:
	@for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory pnr-$$run; \
	done; \
	python3 syn/pnr_report.py $(PNR_DIR) $(PNR_RUNS)
