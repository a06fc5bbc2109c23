# Store buffer line filter layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of the store buffer in u_sq, because the SQ has 287,587
# cells and its store buffer 79,532. The config names no UNIT_INSTANCE, so
# make synth skips it. Take the module from the SQ's netlist with PNR_NETLIST,
# because its parameter defaults are not the store buffer's sizes.
export DESIGN_NAME     = flg_line_tag_filter
export DESIGN_NICKNAME = sq_sb_filter
export UNIT_PARENT     = u_sq
export UNIT_CHILD      = u_sb.u_filter
export SDC_FILE        = $(UNIT_DIR)sq_sb_filter.sdc

# The flow merges the filter into the store buffer, so the block netlist has
# no pins of it to time, and its SDC keeps the interim budget
export UNIT_BUDGET     = interim

export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk
