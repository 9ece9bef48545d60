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

# Floorplan and placement
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Hold repair at the fast corner needs a little margin for the routed wires
export HOLD_SLACK_MARGIN ?= 10

# Keep the triplicated copies out of repair, and report both corners at the end
export POST_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))tmr_dont_touch.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))report_corners.tcl
