# DESIGN_NAME and SYNTH_NETLIST_FILES come from the command line
export PLATFORM    = asap7
export DESIGN_NAME ?= ipr_top

PNR_HOME := $(dir $(realpath $(lastword $(MAKEFILE_LIST))))
REPO_HOME := $(realpath $(PNR_HOME)/../..)

export TOP_SDC_FILE  = $(REPO_HOME)/syn/ipr_top.sdc
export SDC_FILE      = $(REPO_HOME)/syn/ipr_layout.sdc
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)

# corners
export CORNER        = WC
export CORNERS       = WC BC

# macros
MACRO_NAMES          = fakeram7_256x32 fakeram7_2048x39 fakeram_256x128 fakeram_512x8 \
                       fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# macros are moved after placement until a track of the layer above runs
# this far inside their pin centres, which the router needs to reach the pins
export MACRO_PIN_TRACK_OFFSET = 0.011
export POST_MACRO_PLACE_TCL = $(PNR_HOME)macro_snap.tcl

# vias onto the edge pins of these macros are blocked, because the router
# patched them toward the rails behind the pins and left hundreds of faults
export MACRO_PIN_VIA_BLOCK = fakeregfile_.*
export POST_FINAL_REPORT_TCL = $(PNR_HOME)final_def.tcl

# hold buffers after the clock tree, in percent of the cells
export HOLD_BUFFER_PERCENT = 60
export POST_CTS_TCL = $(PNR_HOME)hold_repair.tcl

# slew, capacitance and hold repaired again on the extracted wires after
# detailed routing, with a few ps of hold in hand for the nets that the
# incremental route changes
export ROUTE_HOLD_SLACK_MARGIN = 3
export POST_DETAIL_ROUTE_TCL = $(PNR_HOME)route_hold.tcl

# floorplan
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.60

-include $(PNR_HOME)units/$(DESIGN_NAME).mk
