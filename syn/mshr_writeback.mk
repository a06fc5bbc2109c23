# MSHR writeback entries layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of u_mshr, because the unit has 63,172 cells even at its
# smallest build. The config names no UNIT_INSTANCE, so make synth skips it.
export DESIGN_NAME     = flg_writeback
export DESIGN_NICKNAME = mshr_writeback
export UNIT_PARENT     = u_mshr
export UNIT_CHILD      = u_writeback
export SDC_FILE        = $(UNIT_DIR)mshr_writeback.sdc

export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk
