SYN_THREADS ?= 4

# $(call syn_run,TOP,FILELIST,SDC,OUTDIR,PARAMETERS,BLACKBOXES,LOOPS): synthesize TOP at the slow corner
# The log stays in OUTDIR, and summary.txt keeps the result notes (cells, area, slack).
syn_run = SYN_LIBS="$(SYN_SLOW_LIBS)" SYN_LEFS="$(SYN_LEFS)" SYN_DONT_USE="$(SYN_DONT_USE)" \
  SYN_BLACKBOXES="$(6)" SYN_LOOPS="$(7)" SYN_MEMORY_MAX_BITS="$(SYN_MEMORY_MAX_BITS)" \
  gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(SYN_THREADS) $(5) > $(4)/synth.log 2>&1; status=$$?; \
  sed -n 's/^Note: \[FLOW-04[0-2]\] //p' $(4)/synth.log > $(4)/summary.txt; \
  grep '^ERROR' $(4)/synth.log; \
  [ $$status -eq 0 ] && [ -s $(4)/summary.txt ]

# $(call sta_run,TOP,NETLIST,SDC,OUTDIR): time a netlist, setup at the slow corner and hold at the fast one
sta_run = STA_SLOW_LIBS="$(SYN_SLOW_LIBS)" STA_FAST_LIBS="$(SYN_FAST_LIBS)" STA_TOP=$(1) STA_NETLIST=$(2) \
  STA_SDC=$(3) STA_OUTDIR=$(4) laypnr -no_init -no_splash -threads $(SYN_THREADS) -exit syn/sta.tcl \
  > $(4)/sta.log 2>&1 && [ -s $(4)/sta_summary.txt ]

# $(call pnr_run,RUN,TOP,NETLIST,OUTDIR): lay out a synthesized netlist with the stock flow
pnr_run = $(MAKE) --no-print-directory -C $(4) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  SYN_UNIT=$(1) DESIGN_NAME=$(2) SYNTH_NETLIST_FILES=$(abspath $(3)) OPENROAD_EXE=$$(command -v laypnr) \
  NUM_CORES=$(SYN_THREADS) > $(4)/flow.log 2>&1

SYN_TOOL_COMMANDS = gatesyn laypnr
