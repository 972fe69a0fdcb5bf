# Commands of the simulator, synthesis and equivalence tools used by the Makefile.

# $(call sim_run,FILELIST,TOP,SEED,EXTRA): compile and run a testbench. The tests run one
# per core, so each compiles on SIM_BUILD_THREADS threads. With SIM_FIRST_ERROR set the run
# ends at its first error, as the mutant rows need no more.
SIM_BUILD_THREADS ?= 1
sim_run = poppy sim -F $(1) --top $(2) --seed $(3) --error-exit 1 --build-threads $(SIM_BUILD_THREADS) \
  $(if $(SIM_FIRST_ERROR),--stop-after-errors 1) $(4)

# $(call sim_lint,FILELIST,TOP,EXTRA): compile only
sim_lint = poppy sim -F $(1) --top $(2) --lint-only $(3)

# $(call elab_run,FILELIST,TOP): read the whole design, refuse latches, loops, undriven and multiply driven nets
elab_run = gatesyn lint --top $(2) --rules chip --no-latches -F $(1)

SIM_VERSION = poppy --version
SYN_VERSION = gatesyn --version

# $(call sim_random_init,SEED,MODULE): start MODULE's registers from random two-state values
sim_random_init = --two-state=random:$(1) --two-state-module $(2)

# $(call sim_dpi_lib,LIB): load a shared object holding DPI-C functions
sim_dpi_lib = -sv_lib $(1)

# $(call sim_netlist,NETLIST,CELL_MODELS): a gate-level netlist over the cell models, which
# are libraries and never tops, with their delays and timing checks off
sim_netlist = --timescale 1ns/1ps -nospecify $(1) $(addprefix -v ,$(2))

# $(call sim_also_top,MODULE): elaborate MODULE as a further top, beside the testbench
sim_also_top = --top $(1)

TOOL_COMMANDS = poppy gatesyn
