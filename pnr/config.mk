# Layout of the reduced build on ASAP7, from the netlist that synthesis wrote
# into GTM_NETLIST

export PLATFORM = asap7
export DESIGN_NAME = gtm_top
export DESIGN_NICKNAME = gtm_reduced

export SYNTH_NETLIST_FILES = $(GTM_NETLIST)
export SDC_FILE = $(GTM_PNR_DIR)/gtm_top.sdc

# Macros of the RAM wrappers
GTM_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_128x64 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(GTM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GTM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Setup is timed at the slow corner and hold at the fast one. The macros have
# one Liberty view, which serves both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# Margins that repair works to, in ps
export SETUP_SLACK_MARGIN ?= 0
export HOLD_SLACK_MARGIN ?= 5

# Per-corner figures for the report
export POST_FINAL_REPORT_TCL = $(GTM_PNR_DIR)/figures.tcl
