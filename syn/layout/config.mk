# Layout of the tick-to-trade block on ASAP7
export PLATFORM = asap7
export DESIGN_NAME = ut_t2t_top
export DESIGN_NICKNAME = ut_t2t

# Netlist and constraints come from synthesis (LAYOUT_NETLIST, LAYOUT_SDC)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_SDC)

# RAM macros
LAYOUT_MACROS = fakeram7_256x32 fakeram7_256x34 fakeram_64x20 fakeram_64x22 \
  fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_128x64 \
  fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 fakeram_32x46 fakeram_512x8 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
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
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Timing repair
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 0

# Corner figures and unrouted nets for the report script
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
