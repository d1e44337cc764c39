SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = stg_top_reduced
export DESIGN_NICKNAME = stg

export SDC_FILE = $(SYN_DIR)constraints.sdc
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)

# memory macros behind the RAM wrapper
STG_MACROS ?= fakeram7_2048x39 fakeram7_256x32 fakeram7_256x256 fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(STG_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(STG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow corner for the flow, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 55
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export PRE_FLOORPLAN_TCL = $(SYN_DIR)floorplan_pre.tcl

# Hold is repaired to 20 ps of slack, because the parasitics extracted after routing can take a
# few picoseconds off the hold slack at the macro data pins at BC.
export HOLD_SLACK_MARGIN = 20
