# Layout of one design unit on ASAP7, with the top level's settings
# PNR_DESIGN, PNR_NICKNAME and PNR_NETLIST name the run and its synthesized netlist.
include $(dir $(abspath $(lastword $(MAKEFILE_LIST))))pnr_top.mk

export SDC_FILE = $(LAYOUT_CONFIG_DIR)alp_unit.sdc

# Unit ports are many for the core area, so pins take every track of the
# edge, to avoid a die grown only for its pin count.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Rename's candidate tag inputs end in RN2 flops late in the cycle, and the
# hold buffers on them lost about 26 ps of setup slack between global and
# detailed routing, so the repair of that run aims for 30 ps in hand.
export SETUP_SLACK_MARGIN = $(if $(filter alp_rename_large,$(PNR_NICKNAME)),30,0)
