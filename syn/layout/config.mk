# Layout of one unit of the tick-to-trade block on ASAP7 (UNIT names its module)
ifeq ($(UNIT),)
$(error UNIT must name the module to lay out)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Netlist and constraints come from synthesis (LAYOUT_NETLIST, LAYOUT_SDC)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_SDC)

# RAM macros, every one the wrappers can choose
LAYOUT_MACROS = $(basename $(notdir $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef $(PLATFORM_DIR)/lef/fakeregfile*.lef)))
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The platform has one nominal Liberty view of each macro, so both corners
# read the same one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The macros carry no layout, so their GDS cells stay empty
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 30

# The status unit is a few hundred gates with over 500 ports, so its die is
# sized by the pins around its edge rather than by its cells
ifeq ($(UNIT),ut_event_map)
export CORE_UTILIZATION = 10
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Macros. Their pins sit on M4 along one edge at every track, so they get room
# to climb to M5 before the first strap, rows and cells are kept back from
# them, and the cells nearest them are spread out.
export MACRO_PLACE_HALO = 6 4
export MACRO_ROWS_HALO_X = 4
export MACRO_ROWS_HALO_Y = 2
export PDN_TCL = $(dir $(DESIGN_CONFIG))pdn.tcl
export MACRO_DENSITY_RING = 6
export MACRO_DENSITY_MAX = 40
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_hook.tcl

# Routing. The detailed router stops after 20 iterations, so that a unit
# whose violations no longer fall ends in minutes rather than an hour; the
# units that close do so within a few.
export DETAILED_ROUTE_END_ITERATION = 20

# Timing repair
export HOLD_SLACK_MARGIN ?= 10

# The configuration unit's table read data leave its RAM tiles through their
# row multiplexers, whose hold at the fast corner fell by about 15 ps between
# global and detailed routing, past a 10 ps repair margin
ifeq ($(UNIT),ut_cfg)
export HOLD_SLACK_MARGIN = 25
endif
export SETUP_SLACK_MARGIN ?= 0

# Corner figures and unrouted nets for the report script
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
