# Jigsaw-ROC layout settings on ASAP7

# One block per call, named with its netlist and constraints by the caller
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_BLOCK)
export DESIGN_NICKNAME = jigsaw_roc
export FLOW_VARIANT = $(PNR_BLOCK)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Slow corner for the single-corner steps, and both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register file of the output block queue
ifneq ($(filter jr_out jr_top,$(PNR_BLOCK)),)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
endif

# At 50 % the router left 333 faults on M4 and M5 along the pin edge of the register
# file, and at 40 % six on M4 at its pins once cluster compression had changed the
# netlist, so the output block gets a larger die
ifeq ($(PNR_BLOCK),jr_out)
export CORE_UTILIZATION = 35
endif

# The region is also a macro of the core column. It keeps to M2-M5 with its power pins on M5,
# so that the column routes and runs its M6 straps over it.
ifeq ($(PNR_BLOCK),jr_pix_region)
export MAX_ROUTING_LAYER = M5
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
endif

# Core column with its regions as macros, from the LEF, Liberty and GDS of the region layout
ifeq ($(PNR_BLOCK),jr_core_col)
export ADDITIONAL_LEFS = $(PNR_MACRO_LEFS)
export ADDITIONAL_GDS = $(PNR_MACRO_GDS)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(PNR_MACRO_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(PNR_MACRO_BC_LIBS)
export ADDITIONAL_LIBS = $(PNR_MACRO_WC_LIBS)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))place_regions.tcl
export MACRO_PLACE_HALO = 2 2

# Leave about 21 um beside and 14 um between the region macros. Rows narrower than about 14 um
# beside a macro get no tap cells, so the side channels are kept wider than that.
export CORE_UTILIZATION = 63
export CORE_ASPECT_RATIO = 3.5
export CORE_MARGIN = 4
endif

# Floorplan and placement
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60

# Hold repair at the fast corner needs a little margin for the routed wires
export HOLD_SLACK_MARGIN ?= 10

# Keep the triplicated copies out of repair, and report both corners at the end
export POST_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))tmr_dont_touch.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))report_corners.tcl
