# EXECUTABLES
SIM_EXE    ?= poppy
SYNTH_EXE  ?= gatesyn
ROUTER_EXE ?= laypnr
EQUIV_EXE  ?= eqcheck

# SIMULATION
# The test runner calls this hook with tool-neutral options (see the hook itself).
SIM_HOOK := tools/sim_run.sh

# ELABORATION CHECK
# The chip rules with --no-latches refuse latches, combinational loops, and
# undriven or multiply driven nets. Without them the lint only parses.
ELAB_CMD = $(SYNTH_EXE) --run-record $(ELAB_DIR)/record.json lint \
	--top $(TOP) \
	--rules chip \
	--no-latches \
	--no-async \
	--rising-only \
	--no-three-state \
	--clock clk \
	--reset rst \
	-f $(RTL_FILELIST)

# SYNTHESIS
SYNTH_CMD = $(SYNTH_EXE) --run-record $(SYNTH_DIR)/record.json tools/synth.tcl \
	-top $(TOP) \
	-filelist $(RTL_FILELIST) \
	-sdc $(SDC) \
	-out $(SYNTH_DIR) \
	-threads $(JOBS) \
	-defines "$(SYNTH_DEFINES)" \
	-params "$(SYNTH_PARAMS)" \
	-libs "$(SYNTH_LIBS)" \
	-macro_libs "$(SYNTH_MACRO_LIBS)" \
	-dont_use "$(SYNTH_DONT_USE)" \
	-stages "$(SYNTH_STAGES)"

# LAYOUT
# The router takes OpenROAD's command line, so the stock flow runs it as its OpenROAD.
OPENROAD_EXE := $(shell command -v $(ROUTER_EXE))

# The clock tree's arguments replace the stock flow's. laypnr's tree builder
# spends skew on data paths unless -max_skew bounds it, and left 286 ps between
# a RAM macro's clock and that of its output register, more than hold repair
# could make up within its buffer limit.
ROUTER_CTS_ARGS := -sink_clustering_enable -repair_clock_nets -max_skew 50

# The clock tree step gets this hook first. The port constraints put every port
# delay on a virtual clock, which laypnr then aligns with the tree's arrival at
# the registers in this and every later step.
ROUTER_PRE_CTS_TCL := $(CURDIR)/tools/pre_cts.tcl

# The flow's detailed routing step gets this hook, which repairs hold and setup
# again on extracted parasitics and routes the changed nets.
ROUTER_POST_ROUTE_TCL := $(CURDIR)/tools/route_repair.tcl

# EQUIVALENCE
# Takes a job file written next to the netlist; exit 0 is the only pass.
EQUIV_CMD = $(EQUIV_EXE) --config

# The hook writes the reference and the job, runs the check and leaves
# result.txt in its folder (see the hook itself).
EQUIV_HOOK := tools/equiv.sh

# VERSIONS
TOOL_VERSIONS = \
	$(SIM_EXE) --version; \
	$(SYNTH_EXE) --version; \
	$(ROUTER_EXE) --version; \
	$(EQUIV_EXE) --version
