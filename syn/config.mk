# Layout settings for OpenROAD-flow-scripts, ASAP7

BRC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = brc_top
export DESIGN_NICKNAME = brc_top

# Synthesis runs ahead of the flow and hands over its netlist
export SYNTH_NETLIST_FILES ?= $(BRC_ROOT)/build/pnr/synth/brc_top.v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(BRC_ROOT)/syn/brc_top.sdc

# RAM macros found in the netlist
BRC_MACROS ?=
export ADDITIONAL_LEFS = $(foreach macro,$(BRC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BRC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 10 10
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Room for the macros' pin columns, which are on their side edges
export MACRO_ROWS_HALO_X = 6

# Timing repair
export HOLD_SLACK_MARGIN = 40

# Routing
export PRE_GLOBAL_ROUTE_TCL = $(BRC_ROOT)/syn/macro_pin_guard.tcl
export POST_GLOBAL_ROUTE_TCL = $(BRC_ROOT)/syn/macro_hold_margin_off.tcl
export POST_DETAIL_ROUTE_TCL = $(BRC_ROOT)/syn/macro_pin_guard_off.tcl
