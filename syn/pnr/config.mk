# Layout of the hub, or of one of its units, in ASAP7

PNR_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= qtm_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(PNR_CONFIG_DIR)constraints.sdc

# SRAM macros, from the synthesis list
MACRO_NAMES = $(shell sed -n 's/^\([a-z][a-z0-9_]*\).*/\1/p' $(PNR_CONFIG_DIR)../macros.txt)
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Place the macros in rows by memory before the macro placer, which then finds
# them all fixed and leaves them
export MACRO_PLACEMENT_TCL ?= $(PNR_CONFIG_DIR)macro_place.tcl

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Size the core from the utilization, lowered in steps of 1% where the macro rows of
# macro_place.tcl would not fit, and stop below 20%
export PRE_FLOORPLAN_TCL = $(PNR_CONFIG_DIR)core_size.tcl
export MACRO_FIT_UTILIZATION_STEP = 1
export MACRO_FIT_UTILIZATION_MIN = 20

# Hold repair aims 10 ps past zero, so that routing does not push an end back
# below it, and may add buffers up to 60% of the instance count after the
# clock tree
export HOLD_SLACK_MARGIN = 10
export HOLD_BUFFER_PERCENT ?= 60
export POST_CTS_TCL = $(PNR_CONFIG_DIR)hold_repair.tcl

# Report the worst slack at each corner after the final extraction
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)corner_slack.tcl

# Count unrouted nets right after detailed routing
export POST_DETAIL_ROUTE_TCL = $(PNR_CONFIG_DIR)route_check.tcl
