# Layout settings for one unit on ASAP7, shared by every unit
#
# DESIGN_NAME, SYNTH_NETLIST_FILES and WORK_DIR come from the command line.

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM        = asap7
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE        = $(SYN_DIR)constraints.sdc

# Corners
export CORNER        = WC
export CORNERS       = WC BC

# Memory macros the RAM wrappers use
MACRO_NAMES = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
              fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO = 2 2
export POST_MACRO_PLACE_TCL = $(SYN_DIR)macro_pins.tcl

# Let ports take every track, because ul_csr has more ports than every second
# track of its die edge holds
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Per-corner slacks, open nets and die size for the results table
export POST_FINAL_REPORT_TCL = $(SYN_DIR)signoff_report.tcl

# Repair hold with some margin, because the fast corner leaves short register paths
export HOLD_SLACK_MARGIN ?= 20
