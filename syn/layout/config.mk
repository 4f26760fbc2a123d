# DESIGN_NAME, the netlist and the work folder come from the make include

LAYOUT_DIR             := $(dir $(realpath $(lastword $(MAKEFILE_LIST))))

export PLATFORM         = asap7
export DESIGN_NICKNAME  = $(DESIGN_NAME)
export SDC_FILE         = $(LAYOUT_DIR)unit.sdc

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# macros
MACRO_NAMES = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
              fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 \
              fakeram7_64x28 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS  = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS  = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# corners
# Setup and hold are timed at the slow (WC) and the fast (BC) corner. The
# macros have one Liberty view, which serves both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# sign-off figures
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)signoff.tcl
