# SQ entry flags layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of u_sq, because the SQ has 264,461 cells. The config
# names no UNIT_INSTANCE, so make synth skips it.
export DESIGN_NAME     = flg_sq_entries
export DESIGN_NICKNAME = sq_entries
export UNIT_PARENT     = u_sq
export UNIT_CHILD      = u_entries
export SDC_FILE        = $(UNIT_DIR)sq_entries.sdc

export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk
