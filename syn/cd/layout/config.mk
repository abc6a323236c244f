# Layout of the compensator's layout build (N = 32) on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = cpr_cd_top_layout
export DESIGN_NICKNAME = cpr_cd_layout

LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export SDC_FILE = $(abspath $(LAYOUT_DIR)../cpr_cd.sdc)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# Floorplan and placement
# The transforms' constant products are adder trees as dense in pins as the equalizer's FIR, so the core
# starts at the equalizer's utilization.
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

export NUM_CORES ?= $(shell nproc)

# Per-corner figures for the layout check, written by the engine's hook
export POST_FINAL_REPORT_TCL = $(abspath $(LAYOUT_DIR)../../layout/final_checks.tcl)
