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

# $(call syn_sta,NAME,TOP): time the netlist of a run
# Where SYN_STA_BOX names a black box, the copy that is timed gives it the
# name of its model in place of the one that synthesis made from its parameters.
syn_sta = rm -f $(SYN_DIR)/$(1)/sta_summary.txt $(SYN_DIR)/$(1)/fanout.txt; \
  netlist=$(SYN_DIR)/$(1)/netlist.v; \
  $(if $(SYN_STA_BOX),netlist=$(SYN_DIR)/$(1)/sta_netlist.v; \
    sed 's/\b$(SYN_STA_BOX)__[0-9a-f]*\b/$(SYN_STA_BOX)/g' $(SYN_DIR)/$(1)/netlist.v > $$netlist;) \
  if $(call sta_run,$(2),$$netlist,$(SYN_SDC),$(SYN_DIR)/$(1)); then \
  cat $(SYN_DIR)/$(1)/sta_summary.txt; \
  if [ -f $(SYN_DIR)/$(1)/fanout.txt ]; then grep -E '^(max fanout violations|[a-z]+ nets over the limit) ' $(SYN_DIR)/$(1)/fanout.txt; fi; \
  else echo "sta-$(1): timing of the netlist failed, see $(SYN_DIR)/$(1)/sta.log"; exit 1; fi

# Share of the period that synthesis aims at. Its estimate and every report
# are taken at the full period of the SDC, which layout signs off against.
# The lane rows aim at 0.99, because at 0.97 the row's timing of the whole
# missed by 31 ps on the colour sums' forward select, which 0.99 meets by 44.
SYN_AIM ?= 0.97
synth-raster_row synth-raster_row64 synth-raster_lane synth-raster_lane64: SYN_AIM := 0.99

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
$(eval $(call syn_unit,fp32_add_align,dgs_fp32_add,,AlignStage=1,))
$(eval $(call syn_unit,fp32_mul,dgs_fp32_mul,,,))
$(eval $(call syn_unit,fp32_mul_split,dgs_fp32_mul,,SplitStage=1,))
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
# the model serves the default build of 256 lanes only. An abstract of the
# row (a LEF view) is written with it for the array's fan-out check.
SYN_ROW_MODEL := $(SYN_DIR)/raster_row/model
.PHONY: synth-raster_row_model
synth-raster_row_model:
	@test -s $(SYN_DIR)/raster_row/netlist.v || \
	  { echo "synth-raster_row_model: no row netlist, run make synth-raster_row"; exit 1; }
	@if $(call model_run,dgs_raster_row,$(SYN_DIR)/raster_row/netlist.v,$(SYN_SDC),$(SYN_ROW_MODEL)); then \
	  echo "synth-raster_row_model: $(SYN_ROW_MODEL)_slow.lib, $(SYN_ROW_MODEL)_fast.lib, $(SYN_ROW_MODEL).lef"; \
	else \
	  echo "synth-raster_row_model: failed, see $(SYN_ROW_MODEL).log"; exit 1; \
	fi

synth-top_shell sta-top_shell: SYN_SLOW_LIBS += $(SYN_ROW_MODEL)_slow.lib
synth-top_shell sta-top_shell: SYN_FAST_LIBS += $(SYN_ROW_MODEL)_fast.lib

# ARRAY FAN-OUT
# The default array is timed with the row's abstract and models in place of
# its black boxes. Every net of the shell that a register drives, straight or
# through one inverter or buffer, is held to 16 loads, and so are the nets of
# its ports, RAM macros and rows, whose drivers are registers too. A register
# net whose loads all end in the first stage of one binary32 multiplier is an
# operand net, held to 32. Gate nets are counted for information, since
# layout buffers them.
SYN_FANOUT := $(SYN_DIR)/raster_shell/fanout.txt
synth-raster_shell sta-raster_shell: SYN_STA_BOX := dgs_raster_row
synth-raster_shell sta-raster_shell: export STA_BLOCK := $(abspath $(SYN_ROW_MODEL))
SYN_FANOUT_LIMIT := 16
SYN_OPERAND_FANOUT_LIMIT := 32
synth-raster_shell sta-raster_shell: export STA_MAX_FANOUT := $(SYN_FANOUT_LIMIT)
synth-raster_shell sta-raster_shell: export STA_OPERAND_MAX_FANOUT := $(SYN_OPERAND_FANOUT_LIMIT)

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
# around the row model, which holds every path across the row boundary. The
# array's fan-out is checked before the slack fails the target, so that both
# are printed either way.
synth:
	@$(MAKE) --no-print-directory synth-raster_row
	@$(MAKE) --no-print-directory synth-raster_row_model
	@$(MAKE) --no-print-directory synth-raster_shell
	@$(MAKE) --no-print-directory synth-top_shell
	@block=$$($(call syn_slack,$(SYN_DIR)/top_shell)); row=$$($(call syn_slack,$(SYN_DIR)/raster_row)); \
	if [ -z "$$block" ] || [ -z "$$row" ]; then echo "synth: no setup estimate in a summary"; exit 1; fi; \
	worst=$$(printf '%s\n%s\n' "$$block" "$$row" | sort -g | head -n 1); \
	echo "synth: default build, 256 lanes, worst setup slack $$worst ps by the layout estimate" \
	  "at the SDC's clock (block with row models $$block ps, row alone $$row ps)"; \
	echo "synth: latest paths of the estimate, slack in ps"; \
	{ $(call syn_worst_paths,$(SYN_DIR)/top_shell,10); $(call syn_worst_paths,$(SYN_DIR)/raster_row,10) | \
	  sed 's/^\([^ ]*\) /\1 row: /'; } | sort -g | head -n 10 | sed 's/^/  /'
	@macros=$$($(call syn_cell_count,$(SYN_DIR)/top_shell,$(SYN_MACROS))); \
	if [ -z "$$macros" ]; then echo "synth: no cell usage of the block"; exit 1; fi; \
	echo "synth: block with row models, $$macros RAM macros"
	@$(MAKE) --no-print-directory synth-fanout-check
	@for run in top_shell raster_row; do \
	  slack=$$($(call syn_slack,$(SYN_DIR)/$$run)); \
	  case "$$slack" in ''|-*) echo "synth: $$run misses the clock by the estimate, or has none"; exit 1;; esac; \
	done

# Array fan-out of the last synth-raster_shell, against both limits
.PHONY: synth-fanout-check
synth-fanout-check:
	@test -s $(SYN_FANOUT) || { echo "synth: no fan-out report of the array ($(SYN_FANOUT))"; exit 1; }
	@count() { sed -n "s/^$$1 \([0-9][0-9]*\)$$/\1/p" $(SYN_FANOUT); }; \
	registers=$$(count 'register nets over the limit'); gates=$$(count 'gate nets over the limit'); \
	others=$$(count 'other nets over the limit'); operands=$$(count 'operand nets over the register limit'); \
	operands_over=$$(count 'operand nets over the limit'); \
	largest_register=$$(count 'largest register fanout'); largest_operand=$$(count 'largest operand fanout'); \
	largest_gate=$$(count 'largest gate fanout'); \
	for n in "$$registers" "$$gates" "$$others" "$$operands" "$$operands_over" \
	  "$$largest_register" "$$largest_operand" "$$largest_gate"; do \
	  case "$$n" in ''|*[!0-9]*) echo "synth: a count of $(SYN_FANOUT) is missing or unparsed"; exit 1;; esac; \
	done; \
	echo "synth: array shell gate nets over $(SYN_FANOUT_LIMIT) loads: $$gates (largest $$largest_gate), left to layout"; \
	echo "synth: array shell multiplier operand nets over $(SYN_FANOUT_LIMIT) loads: $$operands (largest $$largest_operand," \
	  "limit $(SYN_OPERAND_FANOUT_LIMIT)), other register nets over $(SYN_FANOUT_LIMIT) loads: $$registers (largest $$largest_register)"; \
	if [ "$$registers" -ne 0 ] || [ "$$others" -ne 0 ] || [ "$$operands_over" -ne 0 ]; then \
	  sed -n '/^Register nets over the limit$$/,/^$$/p' $(SYN_FANOUT) | head -n 22; \
	  awk -v limit=$(SYN_OPERAND_FANOUT_LIMIT) '/^Operand nets of one multiplier$$/ { on = 1; next } \
	    /^$$/ { on = 0 } on && NF == 4 && $$4 ~ /^[0-9]+$$/ && $$4 > limit' $(SYN_FANOUT) | head -n 20; \
	  echo "synth: array shell nets over their limit from $$registers registers, $$operands_over multiplier" \
	    "operands and $$others ports, macros or rows, see $(SYN_FANOUT)"; \
	  exit 1; \
	fi; \
	echo "synth: no register, port, macro or row net of the array shell over $(SYN_FANOUT_LIMIT) loads," \
	  "and no multiplier operand net over $(SYN_OPERAND_FANOUT_LIMIT)"

include syn/pnr.mk
