# PNR_UNIT (the unit's module), PNR_NETLIST and PNR_HOME come from the Makefile
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_HOME)/syn/rcc.sdc

# CORNERS
# The memory macros have one typical Liberty view, which is read at both
# corners because the platform has no slow or fast view of them.
MACRO_NAMES = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
	fakeram7_256x34 fakeram7_256x32 fakeram_512x8 fakeram7_128x64 fakeram7_64x256 \
	fakeram7_64x28 fakeram7_64x25 fakeram7_64x21
MACRO_LIB_FILES = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(MACRO_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(MACRO_LIB_FILES)
export ADDITIONAL_LIBS = $(MACRO_LIB_FILES)
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)

# FLOORPLAN AND PLACEMENT
# Defaults for every unit, and a unit's own value where one is set below.
CORE_UTILIZATION_DEFAULT = 40
PLACE_DENSITY_DEFAULT = 0.60

CORE_UTILIZATION_rcc_path_sel = 30

# The grant pacer has 8,939 port bits, most of them configuration, so its die
# is set by the pins. They take every track, and the core is left emptier.
CORE_UTILIZATION_rcc_grant_pacer = 25

# At 40% the context store's global route overflows beside the FB RAM
# macros, where the write data of every bank crosses one edge.
CORE_UTILIZATION_rcc_ctx_store = 34
PLACE_PINS_ARGS_rcc_grant_pacer = -min_distance 1 -min_distance_in_tracks

# The pacer's pop path runs from the bank and class inputs to pop_flow_o
# within the two port budgets alone. Its pins are kept together on one edge
# (pacer_pins.tcl), and its ports take no buffers, which would add a cell at
# each end of that path.
IO_CONSTRAINTS_rcc_tx_pacer = $(PNR_HOME)/syn/pacer_pins.tcl
DONT_BUFFER_PORTS_rcc_tx_pacer = 1

export CORE_UTILIZATION = $(or $(CORE_UTILIZATION_$(PNR_UNIT)),$(CORE_UTILIZATION_DEFAULT))
export PLACE_DENSITY = $(or $(PLACE_DENSITY_$(PNR_UNIT)),$(PLACE_DENSITY_DEFAULT))
export PLACE_PINS_ARGS = $(PLACE_PINS_ARGS_$(PNR_UNIT))
export IO_CONSTRAINTS = $(IO_CONSTRAINTS_$(PNR_UNIT))
export DONT_BUFFER_PORTS = $(or $(DONT_BUFFER_PORTS_$(PNR_UNIT)),0)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 4 4

# Repair reaches every failing endpoint, and hold repair may add buffers up
# to HOLD_BUFFER_PERCENT of the cells. Hold is repaired with 10 ps to spare on
# placement estimates, because paths into the macros came out a few
# picoseconds faster at the fast corner once routed.
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 10
export HOLD_BUFFER_PERCENT = 100
export PRE_CTS_TCL = $(PNR_HOME)/syn/layout_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_HOME)/syn/layout_hold.tcl

export NUM_CORES ?= 3

export POST_FINAL_REPORT_TCL = $(PNR_HOME)/syn/layout_signoff.tcl
