# Layout of one design unit on ASAP7, with the top level's settings
# PNR_DESIGN, PNR_NICKNAME and PNR_NETLIST name the run and its synthesized netlist.
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))pnr_top.mk

export SDC_FILE = $(LAYOUT_CONFIG_DIR)alp_unit.sdc

# Unit ports are many for the core area, so pins take every track of the
# edge, to avoid a die grown only for its pin count.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
