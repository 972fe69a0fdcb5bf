PNR_DIR := $(BUILD_DIR)/pnr
PNR_THREADS ?= 3

# RUNS
# Any synthesis run of syn/syn.mk with settings in syn/config.mk can be laid
# out as pnr-<run>. make pnr takes the units below, and doc/timing.rst
# ("Layout") says why the others are left out.
PNR_RUNS := fetch ctrl mem_port splat_fetch raster_lane sh project sorter1024 \
  tile_writer binner_cover binner sorter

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

# The full 64-lane array is laid out with hardened lanes, below
$(foreach run,$(filter-out raster64,$(patsubst synth-%,%,$(SYN_UNITS))),$(eval $(call pnr_unit,$(run))))

# Every run, then the report of all; a run that fails does not stop the others
.PHONY: pnr
pnr:
	@for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory pnr-$$run; \
	done; \
	python3 syn/pnr_report.py $(PNR_DIR) $(PNR_RUNS)

# HARDENED LANES
# pnr-raster64 lays out the 64-lane array (synth-raster64_shell) around 64
# copies of the lane's own layout (pnr-raster_lane64). The lane run's abstract,
# a LEF view and a timing model per corner, stands in for each lane as a macro.
PNR_LANE := raster_lane64
PNR_LANE_RESULTS = $(call pnr_results,$(PNR_LANE))
PNR_ARRAY := raster64
PNR_ARRAY_SYN := raster64_shell

# Abstract of the routed lane, in the lane run's results folder
.PHONY: pnr-$(PNR_LANE)-abstract
pnr-$(PNR_LANE)-abstract:
	@if [ ! -f $(PNR_LANE_RESULTS)/6_final.odb ]; then \
	  echo "pnr-$(PNR_LANE)-abstract: the lane has no layout, run make pnr-$(PNR_LANE)"; exit 1; fi
	@if $(call pnr_flow,$(PNR_DIR)/$(PNR_LANE),DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/$(PNR_LANE)) \
	    PNR_RUN=$(PNR_LANE) DESIGN_NAME=$(SYN_TOP_$(PNR_LANE)) SYNTH_NETLIST_FILES=$(abspath $(SYN_DIR)/$(PNR_LANE)/netlist.v) \
	    NUM_CORES=$(PNR_THREADS) do-generate_abstract) > $(PNR_DIR)/$(PNR_LANE)/abstract.log 2>&1 && \
	  [ -s $(PNR_LANE_RESULTS)/dgs_raster_lane.lef ] && [ -s $(PNR_LANE_RESULTS)/dgs_raster_lane_WC.lib ] && \
	  [ -s $(PNR_LANE_RESULTS)/dgs_raster_lane_BC.lib ]; then \
	  echo "pnr-$(PNR_LANE)-abstract: $(PNR_LANE_RESULTS)"; \
	else \
	  echo "pnr-$(PNR_LANE)-abstract: failed, see $(PNR_DIR)/$(PNR_LANE)/abstract.log"; exit 1; \
	fi

# Synthesis names the black-box lane by its parameters, and the array run
# names it after the abstract. The equivalence check takes the synthesized
# name back, so that the lane pins meet the reference's box.
.PHONY: pnr-$(PNR_ARRAY)
pnr-$(PNR_ARRAY): SYN_THREADS = $(PNR_THREADS)
pnr-$(PNR_ARRAY):
	@$(MAKE) --no-print-directory pnr-$(PNR_LANE)-abstract
	@rm -rf $(PNR_DIR)/$(PNR_ARRAY) $(SYN_DIR)/$(PNR_ARRAY_SYN)/stages
	@mkdir -p $(call pnr_results,$(PNR_ARRAY))
	@$(MAKE) --no-print-directory synth-$(PNR_ARRAY_SYN) SYN_THREADS=$(PNR_THREADS) SYN_STAGES=$(abspath $(SYN_DIR)/$(PNR_ARRAY_SYN)/stages)
	@shell=$(SYN_DIR)/$(PNR_ARRAY_SYN)/netlist.v; \
	box=$$(grep -o -m1 'dgs_raster_lane__[0-9a-f]*' $$shell); \
	if [ -z "$$box" ]; then echo "pnr-$(PNR_ARRAY): no black-box lane in $$shell"; exit 1; fi; \
	echo $$box > $(PNR_DIR)/$(PNR_ARRAY)/lane_box; \
	sed "s/\b$$box\b/dgs_raster_lane/g" $$shell > $(PNR_DIR)/$(PNR_ARRAY)/netlist.v
	@cp $(PNR_DIR)/$(PNR_ARRAY)/netlist.v $(call pnr_results,$(PNR_ARRAY))/1_2_yosys.v
	@cp $(SYN_SDC) $(call pnr_results,$(PNR_ARRAY))/1_2_yosys.sdc
	@start=$$(date +%s); \
	if $(call pnr_flow,$(PNR_DIR)/$(PNR_ARRAY),DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/$(PNR_ARRAY)) \
	    PNR_RUN=$(PNR_ARRAY) PNR_LANE_RESULTS=$(PNR_LANE_RESULTS) DESIGN_NAME=$(SYN_TOP_$(PNR_ARRAY_SYN)) \
	    SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$(PNR_ARRAY)/netlist.v) NUM_CORES=$(PNR_THREADS) \
	    -o $(call pnr_results,$(PNR_ARRAY))/1_2_yosys.v \
	    -o $(call pnr_results,$(PNR_ARRAY))/1_2_yosys.sdc) > $(PNR_DIR)/$(PNR_ARRAY)/flow.log 2>&1; then \
	  echo "layout $$(( $$(date +%s) - start ))" > $(PNR_DIR)/$(PNR_ARRAY)/time.txt; \
	else \
	  echo "pnr-$(PNR_ARRAY): layout failed, see $(PNR_DIR)/$(PNR_ARRAY)/flow.log"; exit 1; \
	fi
	@$(MAKE) --no-print-directory eq-$(PNR_ARRAY)
	@python3 syn/pnr_report.py $(PNR_DIR) $(PNR_LANE) $(PNR_ARRAY)

# Equivalence of the array around black-box lanes
.PHONY: eq-$(PNR_ARRAY)
eq-$(PNR_ARRAY): SYN_THREADS = $(PNR_THREADS)
eq-$(PNR_ARRAY):
	@rm -rf $(PNR_DIR)/$(PNR_ARRAY)/eq
	@mkdir -p $(PNR_DIR)/$(PNR_ARRAY)/eq/in
	@sed "s/\bdgs_raster_lane\b/$$(cat $(PNR_DIR)/$(PNR_ARRAY)/lane_box)/g" \
	  $(call pnr_results,$(PNR_ARRAY))/6_final.v > $(PNR_DIR)/$(PNR_ARRAY)/eq/in/net.v
	@cp -r $(SYN_DIR)/$(PNR_ARRAY_SYN)/stages $(PNR_DIR)/$(PNR_ARRAY)/eq/in/stages
	@start=$$(date +%s); \
	if $(call eq_ref,$(SYN_TOP_$(PNR_ARRAY_SYN)),$(abspath $(SYN_DIR)/$(PNR_ARRAY_SYN)/files.f),$(SYN_PARAMETERS_$(PNR_ARRAY_SYN)),$(SYN_MACRO_LIBS),$(PNR_DIR)/$(PNR_ARRAY)/eq/in/ref.v,dgs_raster_lane) \
	    > $(PNR_DIR)/$(PNR_ARRAY)/eq/ref.log 2>&1; then \
	  $(call eq_run,$(PNR_DIR)/$(PNR_ARRAY)/eq,$(SYN_TOP_$(PNR_ARRAY_SYN)),$(SYN_SLOW_LIBS),clk_i); \
	  echo "exit $$?" > $(PNR_DIR)/$(PNR_ARRAY)/eq/status; \
	else \
	  echo "reference failed" > $(PNR_DIR)/$(PNR_ARRAY)/eq/status; \
	fi; \
	sed -i '/^equivalence /d' $(PNR_DIR)/$(PNR_ARRAY)/time.txt; \
	echo "equivalence $$(( $$(date +%s) - start ))" >> $(PNR_DIR)/$(PNR_ARRAY)/time.txt
