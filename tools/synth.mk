SYN_THREADS ?= 4

# $(call syn_run,TOP,FILELIST,SDC,OUTDIR,PARAMETERS,BLACKBOXES,LOOPS): synthesize TOP at the slow corner
# The log stays in OUTDIR, and summary.txt keeps the result notes (cells, area, slack).
syn_run = SYN_LIBS="$(SYN_SLOW_LIBS)" SYN_LEFS="$(SYN_LEFS)" SYN_DONT_USE="$(SYN_DONT_USE)" \
  SYN_BLACKBOXES="$(6)" SYN_LOOPS="$(7)" SYN_MEMORY_MAX_BITS="$(SYN_MEMORY_MAX_BITS)" SYN_STAGES="$(SYN_STAGES)" \
  SYN_KEEP_REGISTERS="$(SYN_KEEP_REGISTERS)" SYN_AIM="$(SYN_AIM)" \
  gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(SYN_THREADS) $(5) > $(4)/synth.log 2>&1; status=$$?; \
  sed -n 's/^Note: \[FLOW-04[0-2]\] //p' $(4)/synth.log > $(4)/summary.txt; \
  grep '^ERROR' $(4)/synth.log; \
  [ $$status -eq 0 ] && [ -s $(4)/summary.txt ]

# $(call sta_run,TOP,NETLIST,SDC,OUTDIR): time a netlist, setup at the slow corner and hold at the fast one
sta_run = STA_SLOW_LIBS="$(SYN_SLOW_LIBS)" STA_FAST_LIBS="$(SYN_FAST_LIBS)" STA_LEFS="$(SYN_LEFS)" \
  STA_TOP=$(1) STA_NETLIST=$(2) STA_SDC=$(3) STA_OUTDIR=$(4) laypnr -no_init -no_splash -threads $(SYN_THREADS) -exit syn/sta.tcl \
  > $(4)/sta.log 2>&1 && [ -s $(4)/sta_summary.txt ]

# $(call pnr_flow,FOLDER,ARGUMENTS): the stock OpenROAD flow in FOLDER, with the router as its OpenROAD
pnr_flow = $(MAKE) --no-print-directory -C $(1) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$$(command -v laypnr) $(2)

# $(call eq_ref,TOP,FILELIST,PARAMETERS,LIBS,OUT,BLACKBOXES): the RTL as the reference of an equivalence check
# Boxes are named by their parameters, as synthesis names them.
eq_ref = gatesyn ref --top $(1) -F $(2) $(addprefix -G ,$(3)) $(addprefix --lib ,$(4)) \
  $(addprefix --blackbox ,$(6)) $(if $(6),--boxes-by-parameters) \
  --findings $(5).findings -o $(5)

# $(call eq_run,FOLDER,TOP,LIBS,CLOCK): prove in/net.v equal to in/ref.v, macros compared at their pins
# The checker refuses inputs in its working folder and paths through links, so
# the inputs lie in FOLDER/in as copies. Only exit 0 is a proof. Where the
# reference holds x (reads past the end of an array that is not a power of two
# deep), an x may take any value in the netlist, and x_rule says so.
eq_run = ( cd $(1) && \
  if grep -qE '^(x|undriven|full_case|parallel_case) ' in/ref.v.findings; then \
    golden_x=dont_care; echo "x of the RTL taken as any value" > x_rule; \
  else \
    golden_x=free; echo "none" > x_rule; \
  fi && { \
  echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(2)'"; \
  echo "verilog_design2_top: '$(2)'"; \
  echo "liberty_files: [$(subst $(space),$(comma) ,$(strip $(3)))]"; \
  echo "mode: replace"; \
  echo "golden_x: $$golden_x"; \
  echo "coarse_cells: true"; \
  echo "clock: ['$(4)']"; \
  echo "hints: ['in/stages']"; \
  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
  echo "threads: $(SYN_THREADS)"; \
  echo "report_json: report.json"; \
  } > job.yaml && eqcheck --config job.yaml > eqcheck.log 2>&1 )

EQ_BUDGET_S ?= 1800
comma := ,
space := $(subst ,, )

SYN_TOOL_COMMANDS = gatesyn laypnr eqcheck

# $(call model_run,TOP,NETLIST,SDC,OUT): Liberty models of a netlist, OUT_slow.lib and OUT_fast.lib, and OUT.lef
model_run = STA_SLOW_LIBS="$(SYN_SLOW_LIBS)" STA_FAST_LIBS="$(SYN_FAST_LIBS)" STA_LEFS="$(SYN_LEFS)" \
  STA_TOP=$(1) STA_NETLIST=$(2) STA_SDC=$(3) STA_MODEL=$(4) laypnr -no_init -no_splash -threads $(SYN_THREADS) \
  -exit syn/sta.tcl > $(4).log 2>&1 && [ -s $(4)_slow.lib ] && [ -s $(4)_fast.lib ] && [ -s $(4).lef ]

# $(call syn_slack,OUTDIR): the setup slack of the layout estimate in OUTDIR/summary.txt, in ps
syn_slack = sed -n -e 's/.* is met with \([0-9.]*\) ps to spare.*/\1/p' \
  -e 's/.* is missed by \([0-9.]*\) ps.*/-\1/p' $(1)/summary.txt | head -n 1

# $(call syn_worst_paths,OUTDIR,COUNT): the COUNT latest paths of the estimate in OUTDIR, over every
# module built apart, as slack at the full period in ps, start and end. The estimate gives each
# path's slack against the aim, and each module's line the time that the aim leaves unused.
syn_worst_paths = awk '/^Module / { module = $$2; unused = $$(NF - 1) } \
  /^Path from .* slack -?[0-9.]+$$/ { sub(/:$$/, "", $$5); printf "%.1f %s %s %s\n", $$NF + unused, module, $$3, $$5 }' \
  $(1)/estimate.txt | sort -g | head -n $(2)

# $(call syn_cell_count,OUTDIR,CELLS): how many instances of the library cells CELLS the netlist in OUTDIR holds
syn_cell_count = test -s $(1)/cells.txt && awk -v names="$(2)" \
  'BEGIN { split(names, list, " "); for (i in list) wanted[list[i]] = 1 } $$3 in wanted { n += $$1 } \
  END { print n + 0 }' $(1)/cells.txt

# Log lines of the router that end a hold repair, for the hold buffer counts of syn/pnr_report.py
PNR_HOLD_PATTERNS = tools/hold_buffers.txt
