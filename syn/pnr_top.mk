# Layout of one build's top level on ASAP7
# PNR_DESIGN, PNR_NICKNAME and PNR_NETLIST name the run and its synthesized netlist.
LAYOUT_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_DESIGN)
export DESIGN_NICKNAME = $(PNR_NICKNAME)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)

# A netlist with kept modules (PNR_HIER=1) is laid out with its hierarchy.
# Its global placement is not timing-driven, because the buffer repair inside
# that step took the buffers between tie cells and kept outputs and left those
# outputs without a driver, and the later repair steps time the paths.
export OPENROAD_HIERARCHICAL = $(if $(filter 1,$(PNR_HIER)),1,0)
ifeq ($(PNR_HIER),1)
export GPL_TIMING_DRIVEN = 0
endif

# In every run with kept modules (the top levels and the register files), an
# output of the run whose net a register drives straight gets a buffer after
# the register, after global placement and before the repairs of the resize
# step.
ifeq ($(PNR_HIER),1)
export PRE_RESIZE_TCL = $(LAYOUT_CONFIG_DIR)pnr_port_drivers.tcl
endif
export SDC_FILE = $(LAYOUT_CONFIG_DIR)alp_top.sdc

# The reset is timed from clock tree synthesis on, so that the repairs after
# it and after global routing meet recovery and removal at every flop.
# Through placement the reset's buffer tree is being built and the clocks are
# ideal, so the false path of the constraint file stays until then.
export PRE_CTS_TCL = $(LAYOUT_CONFIG_DIR)pnr_reset.tcl

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.6
export TNS_END_PERCENT = 100
