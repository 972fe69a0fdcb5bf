BUILD_DIR ?= build
SYN_DIR := $(BUILD_DIR)/syn

include tools/synth.mk

# LIBRARIES
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SYN_SLOW_LIBS := \
  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_FAST_LIBS := \
  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib \
  $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz
SYN_LEFS := \
  $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
  $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# RAM MACROS
# The wrappers build every array of more than 4,096 bits from these. Their
# Liberty files hold one corner only and count time in nanoseconds, so they
# follow the cell libraries, whose picoseconds are the unit of the run.
SYN_MACROS := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
  fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_2048x39
SYN_MACRO_LIBS := $(foreach m,$(SYN_MACROS),$(SYN_LIB_DIR)/$(m).lib)
SYN_SLOW_LIBS += $(SYN_MACRO_LIBS)
SYN_FAST_LIBS += $(SYN_MACRO_LIBS)
SYN_LEFS += $(foreach m,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
SYN_SDC := syn/dgs_top.sdc

# SOURCES
# $(call syn_sources,FOLDERS): the package, the common wrappers, the operators and FOLDERS under rtl/
syn_folders = pkg common fp $(1)
syn_sources = $(abspath rtl/pkg/dgs_pkg.sv \
  $(foreach d,$(filter-out pkg,$(call syn_folders,$(1))),$(wildcard rtl/$(d)/*_pkg.sv)) \
  $(foreach d,$(filter-out pkg,$(call syn_folders,$(1))),$(filter-out %_pkg.sv,$(wildcard rtl/$(d)/*.sv))))

# Reports of the netlist timing, removed before each run so that none is left from an earlier one
SYN_STA_REPORTS := sta_summary.txt borders.txt rows.txt row_ports.txt shell_fanout.txt job_ports.txt

# $(call syn_sta,NAME,TOP): time the netlist of a run
syn_sta = rm -f $(addprefix $(SYN_DIR)/$(1)/,$(SYN_STA_REPORTS)); \
  if $(call sta_run,$(2),$(SYN_DIR)/$(1)/netlist.v,$(SYN_SDC),$(SYN_DIR)/$(1)); then \
  cat $(SYN_DIR)/$(1)/sta_summary.txt; \
  else echo "sta-$(1): timing of the netlist failed, see $(SYN_DIR)/$(1)/sta.log"; exit 1; fi

# $(call syn_check,NAME,FILE,PATTERNS): print a report, false where it is missing or a pattern is found
syn_check = ( test -s $(2) || { echo "synth: no report of the $(1) ($(2))"; exit 1; }; \
  echo "synth: $(1)"; cat $(2); \
  if grep -q $(3) $(2); then echo "synth: the check of the $(1) failed"; exit 1; fi )

# $(call syn_result,NAME,FILE): the same for a report that ends in a result line
syn_result = $(call syn_check,$(1),$(2),-e '^result fail') && \
  ( grep -q '^result pass' $(2) || { echo "synth: no result in the report of the $(1)"; exit 1; } )

# Netlist timing after each run. SYN_STA=0 leaves it out where its memory
# is not to be had, and make sta-<run> runs it later.
SYN_STA ?= 1

# UNITS
# $(call syn_unit,NAME,TOP,FOLDERS,PARAMETERS,BLACKBOXES,LOOPS)
# A loop is NAME=FROM_CELLS:TO_CELLS, register patterns of the flat design.
SYN_UNITS :=
define syn_unit
SYN_UNITS += synth-$(1)
SYN_TOP_$(1) := $(2)
SYN_PARAMETERS_$(1) := $(4)
.PHONY: synth-$(1)
synth-$(1):
	@rm -rf $(SYN_DIR)/$(1)
	@mkdir -p $(SYN_DIR)/$(1)
	@printf '%s\n' +incdir+$(abspath rtl/common) +incdir+$(abspath rtl/top) \
	  $$(call syn_sources,$(3)) > $(SYN_DIR)/$(1)/files.f
	@start=$$$$(date +%s); \
	if $$(call syn_run,$(2),$(SYN_DIR)/$(1)/files.f,$(SYN_SDC),$(SYN_DIR)/$(1),$(4),$(5),$(6)); then \
	  echo "synth-$(1): $(2) $(4), $$$$(( $$$$(date +%s) - start )) s"; cat $(SYN_DIR)/$(1)/summary.txt; \
	else \
	  echo "synth-$(1): $(2) failed, see $(SYN_DIR)/$(1)/synth.log"; exit 1; \
	fi
	@$$(if $$(filter 0,$$(SYN_STA)),echo "sta-$(1): netlist timing not run (SYN_STA=0)",$$(call syn_sta,$(1),$(2)))

# Both corners on the netlist, with ideal clocks
.PHONY: sta-$(1)
sta-$(1):
	@$$(call syn_sta,$(1),$(2))
endef

# Operators
$(eval $(call syn_unit,fp32_add,dgs_fp32_add,,,))
$(eval $(call syn_unit,fp32_mul,dgs_fp32_mul,,,))
$(eval $(call syn_unit,fp32_madd,dgs_fp32_madd,,,))
$(eval $(call syn_unit,fp32_cmp,dgs_fp32_cmp,,,))
$(eval $(call syn_unit,fp32_rcp,dgs_fp32_rcp,,,))
$(eval $(call syn_unit,fp32_rsqrt,dgs_fp32_rsqrt,,,))
$(eval $(call syn_unit,fp32_sqrt,dgs_fp32_sqrt,,,))
$(eval $(call syn_unit,fp16_to_fp32,dgs_fp16_to_fp32,,,))
$(eval $(call syn_unit,fp32_to_fp16,dgs_fp32_to_fp16,,,))
$(eval $(call syn_unit,fp32_to_fix,dgs_fp32_to_fix,,,))
$(eval $(call syn_unit,fix_to_fp32,dgs_fix_to_fp32,,,))

# Blend array
# Recurrences of each lane: transmittance product and colour sums
SYN_LANE_LOOPS := trans=u_trans.y_q*:u_trans.* accumulate=g_acc*.u_acc.y_q*:g_acc*.u_acc.*
SYN_ROW_LOOPS := trans=*u_trans.y_q*:*u_trans.* accumulate=*g_acc*.u_acc.y_q*:*g_acc*.u_acc.*
$(eval $(call syn_unit,raster_row,dgs_raster_row,raster,,,$(SYN_ROW_LOOPS)))
$(eval $(call syn_unit,raster_row64,dgs_raster_row,raster,Lanes=64,,$(SYN_ROW_LOOPS)))
$(eval $(call syn_unit,raster_lane,dgs_raster_lane,raster,,,$(SYN_LANE_LOOPS)))
$(eval $(call syn_unit,raster_lane64,dgs_raster_lane,raster,Lanes=64,,$(SYN_LANE_LOOPS)))
$(eval $(call syn_unit,raster_setup,dgs_raster_setup,raster,,))
$(eval $(call syn_unit,raster64,dgs_raster,raster,Lanes=64,))

# The raised array limit dates from the flop output banks, which now sit in
# RAM wrappers. It has not been lowered again.
synth-raster64 synth-raster64_shell synth-raster_shell synth-top synth-top_shell: SYN_MEMORY_MAX_BITS := 262144

# The array around black-box rows, for the distribution tree and the drain
$(eval $(call syn_unit,raster64_shell,dgs_raster,raster,Lanes=64,dgs_raster_row))
$(eval $(call syn_unit,raster_shell,dgs_raster,raster,,dgs_raster_row))

# Registers that equal others stay where the array or the block is built.
# The copies of the distribution tree and the job registers at the unit ports
# are equal on purpose, and synthesis would otherwise join each set into one
# register that drives all their loads.
SYN_KEEP_RUNS := raster_row raster_row64 raster64 raster64_shell raster_shell top top_shell top_gl_shell
$(foreach run,$(SYN_KEEP_RUNS),synth-$(run)): SYN_KEEP_REGISTERS := 1

# The row's own checks: every input into one register, every output from one
synth-raster_row sta-raster_row synth-raster_row64 sta-raster_row64: export STA_ROW_PORTS := 1

# Other units
$(eval $(call syn_unit,sorter_node,dgs_sorter_merge_node,sorter,,))
$(eval $(call syn_unit,sorter_merger,dgs_sorter_merger,sorter,,))
$(eval $(call syn_unit,sorter,dgs_sorter,sorter,,))
$(eval $(call syn_unit,sorter1024,dgs_sorter,sorter,SortEntries=1024,))
$(eval $(call syn_unit,mem_port,dgs_mem_port,mem,,))
$(eval $(call syn_unit,binner_cover,dgs_binner_cover,binner,,))
$(eval $(call syn_unit,binner,dgs_binner,binner,,))
$(eval $(call syn_unit,project,dgs_project,front,,))
$(eval $(call syn_unit,fetch,dgs_fetch,front,,))
$(eval $(call syn_unit,sh,dgs_sh,front,,))
$(eval $(call syn_unit,splat_lookup,dgs_splat_lookup,splat,,))
$(eval $(call syn_unit,splat_fetch,dgs_splat_fetch,splat,,))
$(eval $(call syn_unit,ctrl,dgs_ctrl,ctrl,,))
# The writer reuses the delay line of the array
$(eval $(call syn_unit,tile_writer,dgs_tile_writer,writer raster,,))

# Whole block, default build
SYN_ALL_FOLDERS := ctrl mem front binner sorter splat raster writer top
$(eval $(call syn_unit,top,dgs_top,$(SYN_ALL_FOLDERS),,))

# Whole block with the rows as cells of a timing model of synth-raster_row
$(eval $(call syn_unit,top_shell,dgs_top,$(SYN_ALL_FOLDERS),,dgs_raster_row))

# ROW MODEL
# The model is written from the row netlist, timed with ideal clocks and no
# wires, and holds the arcs and checks of the row's ports at both corners.
# The library cell takes the place of the black box, so the block is timed
# across the row boundary. The cell ignores the Lanes parameter, which is why
# the model serves the default build of 256 lanes only.
SYN_ROW_MODEL := $(SYN_DIR)/raster_row/model
.PHONY: synth-raster_row_model
synth-raster_row_model:
	@test -s $(SYN_DIR)/raster_row/netlist.v || \
	  { echo "synth-raster_row_model: no row netlist, run make synth-raster_row"; exit 1; }
	@if $(call model_run,dgs_raster_row,$(SYN_DIR)/raster_row/netlist.v,$(SYN_SDC),$(SYN_ROW_MODEL)); then \
	  echo "synth-raster_row_model: $(SYN_ROW_MODEL)_slow.lib, $(SYN_ROW_MODEL)_fast.lib"; \
	else \
	  echo "synth-raster_row_model: failed, see $(SYN_ROW_MODEL).log"; exit 1; \
	fi

synth-top_shell sta-top_shell: SYN_SLOW_LIBS += $(SYN_ROW_MODEL)_slow.lib
synth-top_shell sta-top_shell: SYN_FAST_LIBS += $(SYN_ROW_MODEL)_fast.lib

# CHECKS OF THE BLOCK
# Netlist timing of the block also times the paths behind the registered unit
# ports and across the row boundary, counts the loads of the array's
# registers and follows each job bit from the control unit into the units.
SYN_BORDERS := $(SYN_DIR)/top_shell/borders.txt
SYN_JOB_UNITS := u_fetch u_project u_sh u_binner u_sorter u_splat_fetch u_raster u_tile_writer
synth-top_shell sta-top_shell: export STA_BORDERS := $(abspath $(SYN_BORDERS))
synth-top_shell sta-top_shell: export STA_ROWS := dgs_raster_row*
synth-top_shell sta-top_shell: export STA_SHELL := u_raster.
synth-top_shell sta-top_shell: export STA_SHELL_APART := u_raster.u_setup.* u_raster.k_sigma_q*
synth-top_shell sta-top_shell: export STA_JOB_SOURCE := u_ctrl.u_seq.job_q
synth-top_shell sta-top_shell: export STA_JOB_UNITS := $(SYN_JOB_UNITS)

# Whole block for gate-level simulation
# The smallest build that runs the smoke scene: 64 lanes and 1,024 sort entries. SH keeps
# degree 3, because the smoke scene is lit at degree 3 and a build without SH refuses it.
SYN_GL_PARAMETERS := Lanes=64 SortEntries=1024 ShDegreeMax=3
synth-top_gl_shell: SYN_MEMORY_MAX_BITS := 262144
$(eval $(call syn_unit,top_gl_shell,dgs_top,$(SYN_ALL_FOLDERS),$(SYN_GL_PARAMETERS),dgs_raster_row))

# The row netlist of synth-raster_row64 joins the shell under the name that synthesis
# gave the black box, and the block is renamed so that a wrapper of dgs_top's shape holds it
SYN_GL_NETLIST := $(SYN_DIR)/top_gl/netlist.v
.PHONY: synth-top_gl synth-top_gl-join
synth-top_gl: synth-top_gl_shell synth-raster_row64
	@$(MAKE) --no-print-directory synth-top_gl-join

synth-top_gl-join:
	@mkdir -p $(SYN_DIR)/top_gl
	@shell=$(SYN_DIR)/top_gl_shell/netlist.v; row=$(SYN_DIR)/raster_row64/netlist.v; \
	box=$$(grep -o -m1 'dgs_raster_row__[0-9a-f]*' $$shell); \
	if [ -z "$$box" ]; then echo "synth-top_gl: no black-box row in $$shell"; exit 1; fi; \
	sed 's/^module dgs_top(/module dgs_top_gl(/' $$shell > $(SYN_GL_NETLIST).part && \
	sed "s/^module dgs_raster_row(/module $$box(/" $$row >> $(SYN_GL_NETLIST).part && \
	if [ $$(grep -c -e '^module dgs_top_gl(' -e "^module $$box(" $(SYN_GL_NETLIST).part) -ne 2 ]; then \
	  echo "synth-top_gl: the block or the row module was not found"; exit 1; fi; \
	mv $(SYN_GL_NETLIST).part $(SYN_GL_NETLIST); \
	echo "synth-top_gl: $(SYN_GL_NETLIST), the shell with the row as $$box"

# Every unit run, without the whole block and the full 64-lane array
.PHONY: synth-units synth
synth-units: $(filter-out synth-top synth-top_shell synth-top_gl_shell synth-raster64,$(SYN_UNITS))

# The default build at 256 lanes in one figure: the row alone and the block
# around the row model, which holds every path across the row boundary, then
# the checks of the row ports, the array's fan-out and the job ports
synth:
	@$(MAKE) --no-print-directory synth-raster_row
	@$(MAKE) --no-print-directory synth-raster_row_model
	@$(MAKE) --no-print-directory synth-top_shell
	@block=$$($(call syn_slack,$(SYN_DIR)/top_shell)); row=$$($(call syn_slack,$(SYN_DIR)/raster_row)); \
	if [ -z "$$block" ] || [ -z "$$row" ]; then echo "synth: no setup estimate in a summary"; exit 1; fi; \
	worst=$$(printf '%s\n%s\n' "$$block" "$$row" | sort -g | head -n 1); \
	echo "synth: default build, 256 lanes, worst setup slack $$worst ps by the layout estimate" \
	  "(block with row models $$block ps, row alone $$row ps)"
	@failed=0; \
	$(call syn_check,registered unit ports,$(SYN_BORDERS),-e 'no register fits' -e 'no path into') || failed=1; \
	$(call syn_check,row boundary,$(SYN_DIR)/top_shell/rows.txt,-e 'no cell of' -e ' none') || failed=1; \
	$(call syn_result,row ports,$(SYN_DIR)/raster_row/row_ports.txt) || failed=1; \
	$(call syn_result,array fan-out,$(SYN_DIR)/top_shell/shell_fanout.txt) || failed=1; \
	$(call syn_result,job ports,$(SYN_DIR)/top_shell/job_ports.txt) || failed=1; \
	if [ $$failed -ne 0 ]; then echo "synth: a check failed"; exit 1; fi

include syn/pnr.mk
