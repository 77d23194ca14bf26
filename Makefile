SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

TOP          ?= vtr_top
RTL_FILELIST ?= rtl/vtr.f
RTL_TOP_FILE ?= rtl/vtr_top.v
BUILD        ?= build
JOBS         ?= $(shell nproc)
PYTHON       ?= python3
VERILATOR    ?= verilator
SLANG        ?= slang
SBY          ?= sby

# Test selection: T is a regular expression on test names, SIM is verilator, sim or all.
# COVERAGE=1 builds every Verilator bench with line and branch coverage, which each run
# writes for make coverage.
T        ?=
SIM      ?= all
COVERAGE ?= 1

include tools/tools.mk

# Verilator's makefiles compile through ccache where it is installed. The cache stays in
# the build folder, so a fresh clone starts with an empty one.
CCACHE            := $(shell command -v ccache)
export OBJCACHE   ?= $(if $(CCACHE),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# LINT
# Each configuration is a comma-separated list of top parameters.
LINT_CONFIGS  := default CONN_COUNT=256 CONN_COUNT=64,GAP_RANGES=2,READ_TAGS=32
LINT_WAIVERS   = $(sort $(wildcard rtl/lint/*.vlt))
SLANG_OPTIONS := -Werror --error-limit 0
LINT_TIMEOUT  ?= 1200

# ELABORATION
ELAB_DIR      ?= $(BUILD)/elab
ELAB_TIMEOUT  ?= 900

# SYNTHESIS
# Slow corner, regular threshold voltage. The macros' libraries come last because
# the first library sets the units.
PLATFORM_DIR     = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR    = $(PLATFORM_DIR)/lib/NLDM
SYNTH_LIBS       = $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS = $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib $(ASAP7_LIB_DIR)/fakeregfile_*.lib))
SYNTH_DONT_USE   = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_DEFINES   ?= VTR_MACROS
SYNTH_PARAMS    ?=
SYNTH_DIR       ?= $(BUILD)/synth
SYNTH_TIMEOUT   ?= 3600
SDC             ?= syn/vtr.sdc
SYNTH_UNITS     ?= vtr_ctx_store vtr_host_port vtr_csr vtr_rx_parser vtr_placement \
                   vtr_gap_tracker vtr_wq_fetch vtr_completion vtr_ack_engine \
                   vtr_rto_timer vtr_cc vtr_pacer vtr_tx_builder
SYNTH_UNITS_DIR ?= $(BUILD)/synth

# LAYOUT
PNR_DIR         ?= $(BUILD)/pnr
PNR_PARAMS      ?= CONN_COUNT=256
PNR_TIMEOUT     ?= 7200
PNR_RESULTS      = $(PNR_DIR)/flow/results/asap7/vtr/base
SYNTH_STAGES    ?=

# MUTANTS AND PROOFS
MUTANT_TABLE    ?= dv/mutants/mutants.tsv
FORMAL_TIMEOUT  ?= 3600
FORMAL_TASKS    ?= default

# SEED SWEEP
# Seeds 1 to 50 of every unit row and 1 to 10 of every top-level row, in the team
# simulator unless SIM is given. The shortest runs start first, so that a sweep cut
# short has its unit results.
REGRESS_SEEDS ?= 50,10
REGRESS_SIM   := $(if $(filter command line environment,$(origin SIM)),$(SIM),sim)

# CI step limits in seconds
CI_LINT_TIMEOUT     ?= 2400
CI_TEST_TIMEOUT     ?= 6300
CI_ELAB_TIMEOUT     ?= 600
CI_COVERAGE_TIMEOUT ?= 600
CI_FORMAL_TIMEOUT   ?= 5400
CI_MUTANTS_TIMEOUT  ?= 5400

.PHONY: help lint test measure coverage elab synth synth-units mutants model formal regress pnr-synth pnr pnr-check pnr-gate ci clean tool-versions

help:
	@echo "targets: lint test measure coverage elab synth synth-units mutants model formal regress pnr-synth pnr pnr-check pnr-gate ci clean"
	@echo "options: T=<test regex> SIM=verilator|sim|all JOBS=<n> COVERAGE=0|1"

# A check prints exactly one PASS or FAIL line, and on failure the end of its log.
# $(call check,NAME,LOG,COMMAND)
check = if $(3) >$(2) 2>&1; then echo "PASS $(1)"; \
	else echo "FAIL $(1) (log $(2))"; tail -n 25 $(2) | sed 's/^/    /'; false; fi

# Lint runs every configuration with both linters, JOBS checks at once, and prints each
# check's lines together. A missing top fails every check.
lint:
	@mkdir -p $(BUILD)/lint; \
	lint_check() { \
	  local linter=$$1 config=$$2 params="" name log command result code; \
	  name="lint $$linter $$config"; \
	  log=$(BUILD)/lint/$$linter-$${config//[=,]/_}.log; \
	  if [ ! -f $(RTL_FILELIST) ] || [ ! -f $(RTL_TOP_FILE) ]; then \
	    echo "FAIL $$name ($(RTL_FILELIST) or $(RTL_TOP_FILE) is missing)"; return 1; \
	  fi; \
	  if [ "$$config" != default ]; then \
	    for param in $${config//,/ }; do \
	      if [ $$linter = verilator ]; then params+=" -G$$param"; else params+=" -G $$param"; fi; \
	    done; \
	  fi; \
	  if [ $$linter = verilator ]; then \
	    command="timeout $(LINT_TIMEOUT) $(VERILATOR) --lint-only -Wall --top-module $(TOP) $$params $(LINT_WAIVERS) -f $(RTL_FILELIST)"; \
	  else \
	    command="timeout $(LINT_TIMEOUT) $(SLANG) --top $(TOP) $$params $(SLANG_OPTIONS) -f $(RTL_FILELIST)"; \
	  fi; \
	  result=$$( $(call check,$$name,$$log,$$command) ); \
	  code=$$?; \
	  ( flock 9; echo "$$result" ) 9>$(BUILD)/lint/.print; \
	  return $$code; \
	}; \
	status=0; running=0; \
	for config in $(LINT_CONFIGS); do \
	  for linter in verilator slang; do \
	    if [ $$running -ge $(JOBS) ]; then wait -n || status=1; running=$$((running - 1)); fi; \
	    lint_check $$linter $$config & running=$$((running + 1)); \
	  done; \
	done; \
	while [ $$running -gt 0 ]; do wait -n || status=1; running=$$((running - 1)); done; \
	exit $$status

test:
	@$(PYTHON) scripts/run_tests.py --jobs $(JOBS) --sim $(SIM) --sim-hook $(SIM_HOOK) \
	  --out $(BUILD)/test $(if $(filter 1,$(COVERAGE)),--coverage) $(if $(T),--filter '$(T)')

regress:
	@$(PYTHON) scripts/run_tests.py --jobs $(JOBS) --sim $(REGRESS_SIM) --sim-hook $(SIM_HOOK) \
	  --seed-count $(REGRESS_SEEDS) --shortest-first --out $(BUILD)/regress $(if $(T),--filter '$(T)')

# The long measurement runs (tests_long.tsv), outside CI
measure:
	@$(PYTHON) scripts/run_tests.py --manifest tests_long.tsv --jobs $(JOBS) --sim verilator \
	  --out $(BUILD)/measure $(if $(T),--filter '$(T)')

# Merges the coverage that the Verilator runs of make test wrote, and checks every unit
coverage:
	@$(PYTHON) scripts/coverage_report.py --data $(BUILD)/test/verilator --out $(BUILD)/coverage

elab:
	@mkdir -p $(ELAB_DIR); \
	if [ ! -f $(RTL_FILELIST) ] || [ ! -f $(RTL_TOP_FILE) ]; then \
	  echo "FAIL elab ($(RTL_FILELIST) or $(RTL_TOP_FILE) is missing)"; exit 1; \
	fi; \
	$(call check,elab,$(ELAB_DIR)/elab.log,timeout $(ELAB_TIMEOUT) $(ELAB_CMD))

synth:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -d "$(ASAP7_LIB_DIR)" ]; then \
	  echo "FAIL synth (FLOW_HOME must point at OpenROAD-flow-scripts with the asap7 platform)"; exit 1; \
	fi; \
	if [ ! -f $(RTL_FILELIST) ] || [ ! -f $(RTL_TOP_FILE) ]; then \
	  echo "FAIL synth ($(RTL_FILELIST) or $(RTL_TOP_FILE) is missing)"; exit 1; \
	fi; \
	mkdir -p $(SYNTH_DIR); \
	$(call check,synth $(TOP) $(SYNTH_PARAMS),$(SYNTH_DIR)/synth.log,timeout $(SYNTH_TIMEOUT) $(SYNTH_CMD)) || exit 1; \
	cat $(SYNTH_DIR)/summary.txt

# Every unit alone at full size, each in its own folder
synth-units:
	@status=0; \
	for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth TOP=$$unit SYNTH_DIR=$(SYNTH_UNITS_DIR)/$$unit || status=1; \
	done; \
	exit $$status

mutants:
	@$(PYTHON) scripts/run_mutants.py --table $(MUTANT_TABLE) --jobs $(JOBS) --out $(BUILD)/mutants

model:
	$(MAKE) -C dv/murphi

# Every task that a proof file runs by default, each under its own limit
formal:
	@$(PYTHON) scripts/run_formal.py --out $(BUILD)/formal --jobs $(JOBS) \
	  --timeout $(FORMAL_TIMEOUT) --tasks $(FORMAL_TASKS)

# The layout takes its own synthesis at the reduced size, then the stock flow with
# the router as its OpenROAD. TOP and SDC choose a unit and its constraints.
pnr-synth:
	@$(MAKE) --no-print-directory synth SYNTH_DIR=$(PNR_DIR)/synth SYNTH_PARAMS="$(PNR_PARAMS)" \
	  SYNTH_STAGES=$(PNR_DIR)/synth/stages

pnr: pnr-synth
	timeout $(PNR_TIMEOUT) $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR)/flow \
	  VTR_ROOT=$(CURDIR) \
	  VTR_NETLIST=$(CURDIR)/$(PNR_DIR)/synth/$(TOP).v \
	  DESIGN_NAME=$(TOP) \
	  SDC_FILE=$(CURDIR)/$(SDC) \
	  OPENROAD_EXE=$(OPENROAD_EXE) \
	  CTS_ARGS="$(ROUTER_CTS_ARGS)" \
	  PRE_CTS_TCL=$(ROUTER_PRE_CTS_TCL) \
	  POST_DETAIL_ROUTE_TCL=$(ROUTER_POST_ROUTE_TCL) \
	  NUM_CORES=$(JOBS)
	@$(MAKE) --no-print-directory pnr-check

# The routed netlist against the RTL, then the figures of the layout
pnr-check:
	@$(call check,equivalence $(TOP) $(PNR_PARAMS),$(PNR_DIR)/equiv.log,$(EQUIV_HOOK) \
	  --top $(TOP) --filelist $(RTL_FILELIST) --defines "$(SYNTH_DEFINES)" --params "$(PNR_PARAMS)" \
	  --libs "$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)" --netlist $(PNR_RESULTS)/6_final.v \
	  --stages $(PNR_DIR)/synth/stages --dir $(PNR_DIR)/equiv); \
	$(PYTHON) syn/pnr/summary.py $(PNR_DIR)

# The whole design's netlist of make pnr-synth runs the smoke test from X, under
# a shell that keeps the RTL's parameters and asserts that every control output
# is known after reset. The bench is the RTL bench's filelist without the RTL,
# built with the smoke test's group alone, because other tests reach into the
# RTL's hierarchy, which the netlist does not keep.
GATE_DIR      ?= $(PNR_DIR)/gate
GATE_TEST_SET ?= 24
GATE_CELLS  = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v)) \
              $(PLATFORM_DIR)/verilog/stdcell/empty.v

pnr-gate:
	@mkdir -p $(GATE_DIR); \
	sed 's/^module vtr_top *(/module vtr_top_netlist (/' $(PNR_DIR)/synth/vtr_top.v > $(GATE_DIR)/netlist.v; \
	{ grep -v 'rtl/vtr.f' dv/top/vtr_top_tb.f; echo "-f dv/top_gate/vtr_top_gate.f"; \
	  echo "$(GATE_DIR)/netlist.v"; for cells in $(GATE_CELLS); do echo "-v $$cells"; done; } \
	  > $(GATE_DIR)/gate.f; \
	$(call check,gate-level top_smoke,$(GATE_DIR)/top_smoke.log,$(SIM_HOOK) --filelist $(GATE_DIR)/gate.f \
	  --top vtr_top_tb --seed 1 --param CONN_COUNT=256 --param TEST_SET=$(GATE_TEST_SET) --c dv/dpi/vtr_crc_dpi.c --netlist -- +test=top_smoke)

# CI runs every step, whatever another gave, and prints each step's checks and its
# STEP line together when it ends. The test step starts first, because its top-level
# builds are the longest path. The other steps run beside it with three jobs each at
# niceness 5, between the test runner's longest path (0) and its other jobs (10), and
# coverage merges what the test runs wrote once they are done.
CI_SIDE_JOBS     ?= 3
CI_SIDE_NICENESS ?= 5

ci:
	@mkdir -p $(BUILD)/ci; \
	ci_start=$$(date +%s); \
	step() { \
	  local target=$$1 limit=$$2 jobs=$$3 niceness=$$4 start code; \
	  start=$$(date +%s); \
	  nice -n $$niceness timeout $$limit $(MAKE) --no-print-directory $$target JOBS=$$jobs \
	    >$(BUILD)/ci/$$target.log 2>&1 </dev/null; \
	  code=$$?; \
	  ( flock 9; cat $(BUILD)/ci/$$target.log; \
	    echo "STEP $$target exit $$code after $$(( $$(date +%s) - start )) s" ) 9>$(BUILD)/ci/.print; \
	  return $$code; \
	}; \
	status=0; \
	step test $(CI_TEST_TIMEOUT) $(JOBS) 0 & test_pid=$$!; \
	step lint $(CI_LINT_TIMEOUT) $(CI_SIDE_JOBS) $(CI_SIDE_NICENESS) & lint_pid=$$!; \
	step elab $(CI_ELAB_TIMEOUT) $(CI_SIDE_JOBS) $(CI_SIDE_NICENESS) & elab_pid=$$!; \
	step formal $(CI_FORMAL_TIMEOUT) $(CI_SIDE_JOBS) $(CI_SIDE_NICENESS) & formal_pid=$$!; \
	step mutants $(CI_MUTANTS_TIMEOUT) $(CI_SIDE_JOBS) $(CI_SIDE_NICENESS) & mutants_pid=$$!; \
	wait $$test_pid || status=1; \
	step coverage $(CI_COVERAGE_TIMEOUT) $(JOBS) 0 || status=1; \
	for pid in $$lint_pid $$elab_pid $$formal_pid $$mutants_pid; do wait $$pid || status=1; done; \
	echo "ci: every step ended after $$(( $$(date +%s) - ci_start )) s"; \
	exit $$status

tool-versions:
	@$(TOOL_VERSIONS); $(VERILATOR) --version; $(SLANG) --version; $(SBY) --version

clean:
	rm -rf $(BUILD)
