# Layout of one build's top level on ASAP7
# PNR_DESIGN, PNR_NICKNAME and PNR_NETLIST name the run and its synthesized netlist.
LAYOUT_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_DESIGN)
export DESIGN_NICKNAME = $(PNR_NICKNAME)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)

# The units stay modules of the netlist, so that each can be proved alone
export OPENROAD_HIERARCHICAL = 1
export SDC_FILE = $(LAYOUT_CONFIG_DIR)alp_top.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.6
export TNS_END_PERCENT = 100
