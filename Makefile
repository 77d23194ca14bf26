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
# make pnr lays out every unit alone at 256 connections, with the parameters that
# the top gives it there, from syn/pnr/config.mk and the port constraints
# PNR_UNIT_SDC, PNR_PARALLEL units at a time. It then synthesizes the whole
# design at 256 connections for the gate-level test. make pnr-unit lays out TOP
# with SDC and PNR_PARAMS.
PNR_DIR         ?= $(BUILD)/pnr
PNR_CONN_COUNT  ?= 256
PNR_PARAMS      ?= CONN_COUNT=$(PNR_CONN_COUNT)
PNR_UNITS       ?= $(SYNTH_UNITS)
PNR_UNIT_SDC    ?= syn/unit_ports.sdc
PNR_PARALLEL    ?= 1
PNR_PERIOD      := 3000
PNR_TIMEOUT     ?= 7200
PNR_RESULTS      = $(PNR_DIR)/flow/results/asap7/vtr/base
SYNTH_STAGES    ?=

PAREN := )

# Each unit's parameters as rtl/vtr_top.v sets them at PNR_CONN_COUNT
PNR_PARAMS_vtr_ctx_store   = CONN_COUNT=$(PNR_CONN_COUNT) CLIENT_COUNT=7
PNR_PARAMS_vtr_host_port   = READ_TAGS=128
PNR_PARAMS_vtr_csr         = CONN_COUNT=$(PNR_CONN_COUNT) GAP_RANGES=8 READ_TAGS=128 ERROR_PORTS=3
PNR_PARAMS_vtr_rx_parser   = CONN_COUNT=$(PNR_CONN_COUNT)
PNR_PARAMS_vtr_placement   = CONN_COUNT=$(PNR_CONN_COUNT)
PNR_PARAMS_vtr_gap_tracker = CONN_COUNT=$(PNR_CONN_COUNT) GAP_RANGES=8
PNR_PARAMS_vtr_wq_fetch    = CONN_COUNT=$(PNR_CONN_COUNT) READ_SLOTS=1024
PNR_PARAMS_vtr_completion  =
PNR_PARAMS_vtr_ack_engine  = CONN_COUNT=$(PNR_CONN_COUNT) TICK_W=21
PNR_PARAMS_vtr_rto_timer   = CONN_COUNT=$(PNR_CONN_COUNT)
PNR_PARAMS_vtr_cc          = CONN_COUNT=$(PNR_CONN_COUNT)
PNR_PARAMS_vtr_pacer       = CONN_COUNT=$(PNR_CONN_COUNT) WAKE_PORTS=2
PNR_PARAMS_vtr_tx_builder  = CONN_COUNT=$(PNR_CONN_COUNT)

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

.PHONY: help lint test measure coverage elab synth synth-units mutants model formal regress pnr-synth pnr pnr-unit pnr-check pnr-gate ci clean tool-versions

help:
	@echo "targets: lint test measure coverage elab synth synth-units mutants model formal regress pnr-synth pnr pnr-unit pnr-check pnr-gate ci clean"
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

# Every unit, then the whole design's synthesis and gate-level test. Each job
# writes its own log, whose PASS and FAIL lines are printed when it ends, and
# make pnr fails if any job fails or does not finish.
pnr:
	@mkdir -p $(PNR_DIR); \
	if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "FAIL pnr (FLOW_HOME must point at OpenROAD-flow-scripts)"; exit 1; \
	fi; \
	params_of() { \
	  case $$1 in \
	  $(foreach unit,$(SYNTH_UNITS),$(unit)$(PAREN) echo "$(PNR_PARAMS_$(unit))" ;;) \
	  *) return 1 ;; \
	  esac; \
	}; \
	job() { \
	  local name=$$1 start code params; \
	  start=$$(date +%s); \
	  if [ $$name = gate ]; then \
	    { $(MAKE) --no-print-directory pnr-synth TOP=vtr_top SDC=syn/vtr.sdc \
	        PNR_DIR=$(PNR_DIR)/vtr_top PNR_PARAMS=CONN_COUNT=256 JOBS=$(JOBS) && \
	      $(MAKE) --no-print-directory pnr-gate TOP=vtr_top PNR_DIR=$(PNR_DIR)/vtr_top \
	        PNR_PARAMS=CONN_COUNT=256; } >$(PNR_DIR)/gate.log 2>&1 </dev/null; \
	  elif params=$$(params_of $$name); then \
	    $(MAKE) --no-print-directory pnr-unit TOP=$$name SDC=$(PNR_UNIT_SDC) \
	      PNR_DIR=$(PNR_DIR)/$$name PNR_PARAMS="$$params" JOBS=$(JOBS) \
	      >$(PNR_DIR)/$$name.log 2>&1 </dev/null; \
	  else \
	    echo "FAIL layout $$name (not a unit of the top)" >$(PNR_DIR)/$$name.log; false; \
	  fi; \
	  code=$$?; \
	  ( flock 9; echo "== $$name: exit $$code after $$(( $$(date +%s) - start )) s"; \
	    sed -n -e '/^cells after synthesis:/,/^equivalence:/p' -e '/^\(PASS\|FAIL\) /p' $(PNR_DIR)/$$name.log; \
	    [ $$code -eq 0 ] || tail -n 25 $(PNR_DIR)/$$name.log | sed 's/^/    /' ) 9>$(PNR_DIR)/.print; \
	  return $$code; \
	}; \
	status=0; running=0; failed=""; \
	for name in $(PNR_UNITS) gate; do \
	  if [ $$running -ge $(PNR_PARALLEL) ]; then wait -n || status=1; running=$$((running - 1)); fi; \
	  job $$name & running=$$((running + 1)); \
	done; \
	while [ $$running -gt 0 ]; do wait -n || status=1; running=$$((running - 1)); done; \
	for name in $(PNR_UNITS); do \
	  if grep -q '^PASS pnr summary' $(PNR_DIR)/$$name.log 2>/dev/null; then echo "PASS layout $$name"; \
	  else echo "FAIL layout $$name (log $(PNR_DIR)/$$name.log)"; status=1; fi; \
	done; \
	if grep -q '^PASS gate-level top_smoke' $(PNR_DIR)/gate.log 2>/dev/null; then echo "PASS gate-level top_smoke"; \
	else echo "FAIL gate-level top_smoke (log $(PNR_DIR)/gate.log)"; status=1; fi; \
	exit $$status

pnr-unit: pnr-synth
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

# The routed netlist against the RTL, then the figures of the layout. Either
# failing fails the check.
pnr-check:
	@status=0; \
	$(call check,equivalence $(TOP) $(PNR_PARAMS),$(PNR_DIR)/equiv.log,$(EQUIV_HOOK) \
	  --top $(TOP) --filelist $(RTL_FILELIST) --defines "$(SYNTH_DEFINES)" --params "$(PNR_PARAMS)" \
	  --libs "$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)" --netlist $(PNR_RESULTS)/6_final.v \
	  --stages $(PNR_DIR)/synth/stages --dir $(PNR_DIR)/equiv) || status=1; \
	$(PYTHON) syn/pnr/summary.py $(PNR_DIR) --period $(PNR_PERIOD) || status=1; \
	exit $$status

# The whole design's netlist of make pnr-synth runs the smoke test from X, under
# a shell that keeps the RTL's parameters and asserts that every control output
# is known after reset. The bench is the RTL bench's filelist without the RTL,
# built with the smoke test's group alone, because other tests reach into the
# RTL's hierarchy, which the netlist does not keep.
GATE_DIR      ?= $(PNR_DIR)/gate
GATE_TEST_SET ?= 24
GATE_TIMEOUT  ?= 3600
GATE_NETLIST   = $(PNR_DIR)/synth/vtr_top.v
GATE_LOG       = $(GATE_DIR)/top_smoke.log
GATE_CELLS  = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v)) \
              $(PLATFORM_DIR)/verilog/stdcell/empty.v

# The simulator exits 0 after the bench prints TEST FAILED, so a pass also needs
# exactly one TEST PASSED line and no failure line in the log, as in make test.
GATE_FAILURES = ^TEST FAILED|\bFAIL|%Error|Assertion failed|\$$error

pnr-gate:
	@mkdir -p $(GATE_DIR); \
	rm -f $(GATE_DIR)/netlist.v $(GATE_DIR)/gate.f $(GATE_LOG); \
	if [ "$(TOP)" != vtr_top ] || [ "$(PNR_PARAMS)" != CONN_COUNT=256 ]; then \
	  echo "FAIL gate-level top_smoke (the shell takes vtr_top at CONN_COUNT=256, not $(TOP) $(PNR_PARAMS))"; exit 1; \
	fi; \
	if [ ! -s $(GATE_NETLIST) ]; then \
	  echo "FAIL gate-level top_smoke ($(GATE_NETLIST) is missing or empty)"; exit 1; \
	fi; \
	sed 's/^module vtr_top *(/module vtr_top_netlist (/' $(GATE_NETLIST) > $(GATE_DIR)/netlist.v || exit 1; \
	{ grep -v 'rtl/vtr.f' dv/top/vtr_top_tb.f; echo "-f dv/top_gate/vtr_top_gate.f"; \
	  echo "$(GATE_DIR)/netlist.v"; for cells in $(GATE_CELLS); do echo "-v $$cells"; done; } \
	  > $(GATE_DIR)/gate.f || exit 1; \
	timeout $(GATE_TIMEOUT) $(SIM_HOOK) --filelist $(GATE_DIR)/gate.f --top vtr_top_tb --seed 1 \
	  --param CONN_COUNT=256 --param TEST_SET=$(GATE_TEST_SET) --c dv/dpi/vtr_crc_dpi.c --netlist \
	  -- +test=top_smoke >$(GATE_LOG) 2>&1; \
	code=$$?; \
	passed=$$(grep -cx 'TEST PASSED' $(GATE_LOG)); \
	if [ $$code -eq 0 ] && [ "$$passed" = 1 ] && ! grep -qE '$(GATE_FAILURES)' $(GATE_LOG); then \
	  echo "PASS gate-level top_smoke"; \
	else \
	  echo "FAIL gate-level top_smoke (exit $$code, $$passed lines TEST PASSED, log $(GATE_LOG))"; \
	  tail -n 25 $(GATE_LOG) | sed 's/^/    /'; exit 1; \
	fi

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
