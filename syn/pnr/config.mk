# DESIGN
VTR_ROOT    := $(abspath $(dir $(DESIGN_CONFIG))/../..)
VTR_NETLIST ?= $(VTR_ROOT)/build/pnr/synth/vtr_top.v

export PLATFORM        = asap7
export DESIGN_NAME     = vtr_top
export DESIGN_NICKNAME = vtr

# The netlist comes from the project's own synthesis at the reduced size.
export SYNTH_NETLIST_FILES = $(VTR_NETLIST)
export VERILOG_FILES       = $(VTR_NETLIST)
export SDC_FILE            = $(VTR_ROOT)/syn/vtr.sdc

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# The platform's RAM and register-file macros have no layout, so their GDS
# cells stay empty. The RAM wrappers use the one-port fakeram7 macros alone,
# and the register files are kept for the harness trials.
export ADDITIONAL_LEFS  = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef $(PLATFORM_DIR)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS  = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib))
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# FLOORPLAN
# At 0.55 placement left router shorts on M6 over the write fence's entry RAM
# macro, in two detailed routes with different seeds.
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55
ifeq ($(DESIGN_NAME),vtr_placement)
export PLACE_DENSITY    = 0.50
endif

# The work-queue fetch holds 67,000 registers, most of them in flop arrays
# whose enable feeds each register back, and at BC every such loop needs 20
# to 50 ps of hold buffers against the clock uncertainty. At 0.55 the rows
# around these registers filled before hold was met, so the unit is placed
# more loosely, with room for the buffers beside the registers.
ifeq ($(DESIGN_NAME),vtr_wq_fetch)
export PLACE_DENSITY    = 0.35
endif

# TIMING REPAIR
# Hold is repaired to 20 ps above zero, because the routed parasitics took a
# few picoseconds back from a repair to zero at BC.
export HOLD_SLACK_MARGIN = 20

# HOOKS
export POST_CTS_TCL          = $(VTR_ROOT)/syn/pnr/hold.tcl
export POST_FINAL_REPORT_TCL = $(VTR_ROOT)/syn/pnr/corners.tcl
