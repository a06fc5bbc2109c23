# SQ store-address pipe layout on ASAP7

UNIT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Lay out one child of u_sq, because the SQ has 264,461 cells. The config
# names no UNIT_INSTANCE, so make synth skips it.
export DESIGN_NAME     = flg_sta_pipe
export DESIGN_NICKNAME = sq_sta_pipe
export UNIT_PARENT     = u_sq
export UNIT_CHILD      = u_sta_pipe
export SDC_FILE        = $(UNIT_DIR)sq_sta_pipe.sdc

# Spread the core so that its 2,213 port pins fit on its edges, because
# the pin placer finds about 10 pin positions per um of core perimeter
export CORE_UTILIZATION  = 25
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

include $(UNIT_DIR)unit.mk
