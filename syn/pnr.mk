PNR_DIR := $(BUILD_DIR)/pnr
PNR_THREADS ?= 3

# RUNS
# Any synthesis run of syn/syn.mk with settings in syn/config.mk can be laid
# out as pnr-<run>. make pnr takes the units below: the binner first, with
# the smaller runs beside it, then the larger ones, the lane row and the
# array ahead. doc/timing.rst ("Layout") says why the others are left out.
PNR_RUNS := binner splat_fetch sh binner_cover sorter mem_port ctrl fetch raster_row raster \
  project tile_writer sorter1024

# Runs of make pnr at once. The binner peaked at 11.9 GB, the array at
# 8.6 GB, the tile writer and the lane row at 5.5 and 5.3 GB, and every other
# run at up to 4.3 GB. The runs of over 3.7 GB wait for the binner (below),
# so that beside its peak two runs take at most 7.1 GB, and three runs fit
# 24 GB where four do not.
PNR_JOBS ?= 3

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
	@python3 syn/pnr_report.py --hold-patterns $(PNR_HOLD_PATTERNS) $(PNR_DIR) $(1)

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

# The arrays are laid out around hardened rows, below
$(foreach run,$(filter-out raster64,$(patsubst synth-%,%,$(SYN_UNITS))),$(eval $(call pnr_unit,$(run))))

# Every run, PNR_JOBS at a time in the order of PNR_RUNS, then the report of
# all. A run that fails stops none of the others. The array waits for its row
# run, and starts also where the row misses timing, because it needs only
# the row's layout. Each run and the flow under it take one make job and
# stop at their first error, because the flow's own makefile does not
# build in parallel.
PNR_JOB_TARGETS := $(addprefix pnr-job-,$(PNR_RUNS))
.PHONY: pnr $(PNR_JOB_TARGETS)
pnr:
	@$(MAKE) --no-print-directory -j $(PNR_JOBS) -k --output-sync=target $(PNR_JOB_TARGETS); \
	python3 syn/pnr_report.py --hold-patterns $(PNR_HOLD_PATTERNS) $(PNR_DIR) $(PNR_RUNS)

# Once a run of make pnr has ended, the flow's intermediate databases, the
# DEF and the equivalence inputs are removed, because all runs together
# outgrow the disk. The final database, GDS, netlist, constraints and
# parasitics stay for the reports, and for the row's abstract and the GDS
# that the array merges. PNR_KEEP=1 keeps everything.
PNR_KEEP ?= 0
pnr_clean = find $(call pnr_results,$(1)) -maxdepth 1 -type f ! -name '6_final.odb' ! -name '6_final.v' \
  ! -name '6_final.gds' ! -name '6_final.sdc' ! -name '6_final.spef' ! -name '*.lef' ! -name '*.lib' \
  -delete; \
  rm -rf $(PNR_DIR)/$(1)/eq/in

$(PNR_JOB_TARGETS): pnr-job-%:
	-@$(MAKE) --no-print-directory -j1 -S pnr-$*
	@$(if $(filter 1,$(PNR_KEEP)),true,$(call pnr_clean,$*))

pnr-job-raster: pnr-job-raster_row pnr-job-binner
pnr-job-project pnr-job-raster_row pnr-job-tile_writer pnr-job-sorter1024: pnr-job-binner

# HARDENED ROWS
# pnr-raster lays out the default array (synth-raster_shell) around 16 copies
# of the row's own layout (pnr-raster_row), and pnr-raster64 the 64-lane
# array (synth-raster64_shell) around 4 copies of pnr-raster_row64. The row
# run's abstract, a LEF view and a timing model per corner, stands in for
# each row as a macro. Synthesis names the black-box row by its parameters,
# and the array run names it after the abstract. The equivalence check takes
# the synthesized name back, so that the row pins meet the reference's box.
# The shell is synthesized without its netlist timing, whose fan-out check
# needs the row model of make synth, because the layout times it in full.

# $(call pnr_array,ARRAY,SHELL,BLOCK,MODULE): layout of ARRAY from the
# synthesis run SHELL around the routed block run BLOCK of module MODULE
define pnr_array
# Abstract of the routed block, in the block run's results folder
.PHONY: pnr-$(3)-abstract
pnr-$(3)-abstract:
	@if [ ! -f $(call pnr_results,$(3))/6_final.odb ]; then \
	  echo "pnr-$(3)-abstract: the block has no layout, run make pnr-$(3)"; exit 1; fi
	@if $$(call pnr_flow,$(PNR_DIR)/$(3),DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/$(3)) \
	    PNR_RUN=$(3) DESIGN_NAME=$(4) SYNTH_NETLIST_FILES=$(abspath $(SYN_DIR)/$(3)/netlist.v) \
	    NUM_CORES=$(PNR_THREADS) do-generate_abstract) > $(PNR_DIR)/$(3)/abstract.log 2>&1 && \
	  [ -s $(call pnr_results,$(3))/$(4).lef ] && [ -s $(call pnr_results,$(3))/$(4)_WC.lib ] && \
	  [ -s $(call pnr_results,$(3))/$(4)_BC.lib ]; then \
	  echo "pnr-$(3)-abstract: $(call pnr_results,$(3))"; \
	else \
	  echo "pnr-$(3)-abstract: failed, see $(PNR_DIR)/$(3)/abstract.log"; exit 1; \
	fi

.PHONY: pnr-$(1)
pnr-$(1): SYN_THREADS = $(PNR_THREADS)
pnr-$(1):
	@$(MAKE) --no-print-directory pnr-$(3)-abstract
	@rm -rf $(PNR_DIR)/$(1) $(SYN_DIR)/$(2)/stages
	@mkdir -p $(call pnr_results,$(1))
	@$(MAKE) --no-print-directory synth-$(2) SYN_STA=0 SYN_THREADS=$(PNR_THREADS) SYN_STAGES=$(abspath $(SYN_DIR)/$(2)/stages)
	@shell=$(SYN_DIR)/$(2)/netlist.v; \
	box=$$$$(grep -o -m1 '$(4)__[0-9a-f]*' $$$$shell); \
	if [ -z "$$$$box" ]; then echo "pnr-$(1): no black-box $(4) in $$$$shell"; exit 1; fi; \
	echo $$$$box > $(PNR_DIR)/$(1)/box; \
	sed "s/\b$$$$box\b/$(4)/g" $$$$shell > $(PNR_DIR)/$(1)/netlist.v
	@cp $(PNR_DIR)/$(1)/netlist.v $(call pnr_results,$(1))/1_2_yosys.v
	@cp $(SYN_SDC) $(call pnr_results,$(1))/1_2_yosys.sdc
	@start=$$$$(date +%s); \
	if $$(call pnr_flow,$(PNR_DIR)/$(1),DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/$(1)) \
	    PNR_RUN=$(1) PNR_BLOCK_RESULTS=$(call pnr_results,$(3)) DESIGN_NAME=$(SYN_TOP_$(2)) \
	    SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$(1)/netlist.v) NUM_CORES=$(PNR_THREADS) \
	    -o $(call pnr_results,$(1))/1_2_yosys.v \
	    -o $(call pnr_results,$(1))/1_2_yosys.sdc) > $(PNR_DIR)/$(1)/flow.log 2>&1; then \
	  echo "layout $$$$(( $$$$(date +%s) - start ))" > $(PNR_DIR)/$(1)/time.txt; \
	else \
	  echo "pnr-$(1): layout failed, see $(PNR_DIR)/$(1)/flow.log"; exit 1; \
	fi
	@$(MAKE) --no-print-directory eq-$(1)
	@python3 syn/pnr_report.py --hold-patterns $(PNR_HOLD_PATTERNS) $(PNR_DIR) $(3) $(1)

# Equivalence of the array around black-box blocks
.PHONY: eq-$(1)
eq-$(1): SYN_THREADS = $(PNR_THREADS)
eq-$(1):
	@rm -rf $(PNR_DIR)/$(1)/eq
	@mkdir -p $(PNR_DIR)/$(1)/eq/in
	@sed "s/\b$(4)\b/$$$$(cat $(PNR_DIR)/$(1)/box)/g" \
	  $(call pnr_results,$(1))/6_final.v > $(PNR_DIR)/$(1)/eq/in/net.v
	@cp -r $(SYN_DIR)/$(2)/stages $(PNR_DIR)/$(1)/eq/in/stages
	@start=$$$$(date +%s); \
	if $$(call eq_ref,$(SYN_TOP_$(2)),$(abspath $(SYN_DIR)/$(2)/files.f),$(SYN_PARAMETERS_$(2)),$(SYN_MACRO_LIBS),$(PNR_DIR)/$(1)/eq/in/ref.v,$(4)) \
	    > $(PNR_DIR)/$(1)/eq/ref.log 2>&1; then \
	  $$(call eq_run,$(PNR_DIR)/$(1)/eq,$(SYN_TOP_$(2)),$(SYN_SLOW_LIBS),clk_i); \
	  echo "exit $$$$?" > $(PNR_DIR)/$(1)/eq/status; \
	else \
	  echo "reference failed" > $(PNR_DIR)/$(1)/eq/status; \
	fi; \
	sed -i '/^equivalence /d' $(PNR_DIR)/$(1)/time.txt; \
	echo "equivalence $$$$(( $$$$(date +%s) - start ))" >> $(PNR_DIR)/$(1)/time.txt
endef

$(eval $(call pnr_array,raster,raster_shell,raster_row,dgs_raster_row))
$(eval $(call pnr_array,raster64,raster64_shell,raster_row64,dgs_raster_row))
