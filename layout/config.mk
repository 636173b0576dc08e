# Gigha-TWA layout at the reduced size

LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(LAYOUT_DIR)/..)

export DESIGN_NAME = gtw_layout_top
export DESIGN_NICKNAME = gtw
export PLATFORM = asap7

# Design sources and constraints
export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(shell cat $(LAYOUT_DIR)/gtw_layout.f))
export VERILOG_DEFINES = -DGTW_RAM_MACROS
export SDC_FILE = $(PROJECT_DIR)/syn/gtw.sdc

# The layout starts from a synthesized netlist, never from the sources
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES must name the synthesized netlist of $(DESIGN_NAME))
endif

# Register-file macros of the table and ring RAMs
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/macro_place.tcl

# Slow and fast corners, with the macro's single Liberty view at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement. The macros stand in rows along the bottom and top of a wide core,
# so the pins stay off those edges.
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 0.8
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*
# Spread the cells below the usual density, because the hold buffers on the input ports
# otherwise crowd the middle of the pin edges past what global routing can fill.
export PLACE_DENSITY = 0.50

# Time the reset once placement has buffered it
export PRE_CTS_TCL = $(LAYOUT_DIR)/time_reset.tcl

# Send fewer M5 wires across the macro rows and along their edges, where detailed routing can
# leave end-of-line violations
export PRE_GLOBAL_ROUTE_TCL = $(LAYOUT_DIR)/macro_route_capacity.tcl

# Check routing and slack at both corners after the final extraction
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl
