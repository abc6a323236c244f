# Layout of the 12-lane build on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = cpr_top_layout
export DESIGN_NICKNAME = cpr_layout

LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export SDC_FILE = $(abspath $(LAYOUT_DIR)../cpr.sdc)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# Floorplan and placement
export CORE_UTILIZATION = 55
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.65

export NUM_CORES ?= $(shell nproc)

# Per-corner figures for the layout check
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)final_checks.tcl
