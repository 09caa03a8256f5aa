# Flow settings of every beamformer design that is laid out
#
# syn/bf_pnr.mk sets PNR_DESIGN, PNR_TOP and PNR_NETLIST for each design. The sizes were fixed in
# synthesis, so the flow sees only the netlist.

BF_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_DESIGN)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(BF_SYN_DIR)/bf_pnr.sdc

# RAM macros of the channel buffer and the band accumulator
BF_FLOW_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach macro,$(BF_FLOW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BF_FLOW_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# pst_bf_rdma has some 1,600 ports on 630 um2 of cells, more than the edge of a 45 % core can take,
# so its core is made sparser
BF_SPARSE_DESIGNS = bf_rdma
export CORE_UTILIZATION = $(if $(filter $(BF_SPARSE_DESIGNS),$(PNR_DESIGN)),25,45)
export PLACE_DENSITY_LB_ADDON = 0.10

# Timing repair
export TNS_END_PERCENT = 100

# Hooks: ports and reset timed again before the clock tree, and the figures of the final stage
export PRE_CTS_TCL = $(BF_SYN_DIR)/bf_pre_cts.tcl
export POST_FINAL_REPORT_TCL = $(BF_SYN_DIR)/final_figures.tcl
