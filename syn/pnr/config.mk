# Layout of one block on ASAP7

PNR_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= sph_vpu
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Netlist and constraints
# SYNTH_NETLIST_FILES is given on the command line, one netlist for each block.
export SDC_FILE = $(PNR_CONFIG_DIR)constraint.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC

# Register-file macros
# The macros come with one Liberty file, which serves both corners.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 10 10
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)macro_place.tcl
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Timing repair
# Hold is repaired 20 ps past zero, because the extraction after routing
# moves hold slack by a few ps against the estimate that repair works on.
export HOLD_SLACK_MARGIN = 20

# Hooks
export PRE_CTS_TCL = $(PNR_CONFIG_DIR)port_delay.tcl
export POST_CTS_TCL = $(PNR_CONFIG_DIR)hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)signoff.tcl
