# Layout settings for the OpenROAD flow, shared by every laid-out design
#
# The Makefile's Layout section gives PNR_DESIGN (the design's name), PNR_TOP (its top module) and
# PNR_NETLIST (its netlist from synthesis for layout). The size parameters are set in synthesis,
# so the layout sees only the netlist.

PNR_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_DESIGN)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SYN_DIR)/pnr.sdc

# RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef $(PLATFORM_DIR)/lef/fakeram_64x22.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram_256x128.lib $(LIB_DIR)/fakeram_64x22.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners, the slow one for the stages that take one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 45
export PLACE_DENSITY_LB_ADDON = 0.10

# Timing repair on every violating endpoint
export TNS_END_PERCENT = 100

# Hooks: the synchronized reset is timed from clock tree synthesis on, and the final stage writes
# the slack of each corner and the routing figures for the report script.
export PRE_CTS_TCL = $(PNR_SYN_DIR)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(PNR_SYN_DIR)/final_figures.tcl
