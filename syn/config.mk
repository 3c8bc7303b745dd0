# Medan-FTL layout, ASAP7

LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(LAYOUT_DIR)/..)

# One block or unit of the design, by its module name
export DESIGN_NAME ?= mdn_ftl
export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = asap7

# Netlist of synthesis and the layout constraints
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/synth/$(DESIGN_NAME).v
export SDC_FILE = $(LAYOUT_DIR)/mdn_ftl_layout.sdc

# SRAM macros
LAYOUT_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_64x25 \
  fakeram7_256x34 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for the flow, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan. The reset tree harness takes a die the size of the whole block instead: the unit
# cores add up to about 169,000 um2, a square of 412 um, and the die leaves room between them.
ifeq ($(DESIGN_NAME),mdn_reset_tree)
export SDC_FILE = $(LAYOUT_DIR)/reset_tree/mdn_reset_tree.sdc
export DIE_AREA = 0 0 440 440
export CORE_AREA = 2 2 438 438
export IO_CONSTRAINTS = $(LAYOUT_DIR)/reset_tree/mdn_reset_tree_pins.tcl
else ifeq ($(DESIGN_NAME),mdn_sched)
# The scheduler's intakes, pending-program lookup and owed outputs crowd metal 4, and routing
# left shorts there at 55 % and at 45 %, so its core is sized at 40 %.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
else
export CORE_UTILIZATION = 55
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif
export PLACE_DENSITY = 0.62
export MACRO_PLACE_HALO = 2 2

# Let pins take every track. The smallest units have more port bits than a core sized by their
# cell area has places for at every second track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Per-corner figures after the final report
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/layout_corners.tcl

# Reset pins untimed before placement, timed from the clock tree on
export PRE_FLOORPLAN_TCL = $(LAYOUT_DIR)/layout_reset_untimed.tcl
export PRE_CTS_TCL = $(LAYOUT_DIR)/layout_reset_timed.tcl
